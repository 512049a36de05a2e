// =============================================================================
// tb_top_fault_phases.svh
// Sector ECC, metadata flush failure and reset pulse runs
// =============================================================================

// =============================================================================
// Constants
// =============================================================================

localparam addr_t SECTOR_BASE = 40'h00_B000_0000;
localparam int    SECTOR_EVICT_SET = 40;
localparam int    SECTOR_PARTIAL_SET = 2;
localparam int    SECTOR_CANARY_SET = 6;
localparam int    SECTOR_TRAFFIC_SET = 200;
localparam int    SECTOR_TRAFFIC_SETS = 2;
localparam int    SECTOR_TRAFFIC_TAGS = 24;
localparam int    SECTOR_FILLERS = 20;
localparam int    SECTOR_EXTRA_FILLERS = 12;
localparam int    SECTOR_SCRUB_INTERVAL = 2;
localparam int    SECTOR_SCRUB_BUDGET = 100_000;
localparam int    WRITE_BACK_WAIT = 2000;
localparam int    ARRAY_SETTLE = 64;

localparam int    META_FLUSH_SURFACE = 3;
localparam addr_t META_FLUSH_BASE = 40'h00_7600_0000;
localparam int    META_FLUSH_PITCH = 16;
localparam int    META_FLUSH_HEIGHT = 4;
localparam int    META_FLUSH_CTRL = 32'h23;
localparam int    META_FLUSH_COUNT = 1000;

localparam int    PULSE_ROUNDS = 4;
localparam int    PULSE_ALIGN = 200;
localparam int    FLUSH_BUDGET = 400_000;

typedef struct {
  addr_t       addr;
  logic [31:0] info;
} error_record_t;

int reset_low_edges = 0;

always @(posedge clk) begin
  if (!rst_n) reset_low_edges++;
end

// =============================================================================
// Named checks
// =============================================================================

function automatic void named_fail(string name, string text);
  /*verilator no_inline_task*/
  $display("CHECK FAILED %s: %s [cycle %0d, phase %s]", name, text, cycle, phase);
  check_errors.push_back({name, ": ", text});
endfunction

function automatic void named_model_errors(string name);
  /*verilator no_inline_task*/
  foreach (model.held_errors[i]) named_fail(name, model.held_errors[i]);
  model.held_errors.delete();
endfunction

function automatic string record_text(error_record_t r);
  return $sformatf("source %0d unit %0d address %010h uncorrected %0b info %08h", r.info[27:24],
                   r.info[19:16], r.addr, r.info[30], r.info);
endfunction

// Every record in the queue, popped; dropped records are reported as such
task automatic read_records(string name, ref error_record_t records[$]);
  /*verilator no_inline_task*/
  logic [31:0] status;
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] info;
  apb_read(REG_ERRQ_STATUS, status);
  for (int i = 0; i < int'(status[5:0]); i++) begin
    error_record_t r;
    apb_read(REG_ERRQ_ADDR_LO, low);
    apb_read(REG_ERRQ_ADDR_HI, high);
    apb_read(REG_ERRQ_INFO, info);
    r.addr = {high[7:0], low};
    r.info = info;
    records.push_back(r);
    apb_write(REG_ERRQ_POP, 32'h1, 4'h1);
  end
  if (status[31:16] != 0) begin
    named_fail(name, $sformatf("%0d error records dropped from a full queue", status[31:16]));
    apb_write(REG_ERRQ_POP, 32'h1, 4'h1);
  end
endtask

task automatic expect_no_records(string name);
  /*verilator no_inline_task*/
  error_record_t records[$];
  read_records(name, records);
  foreach (records[i]) named_fail(name, {"record with nothing injected: ", record_text(records[i])});
endtask

task automatic expect_counts(string name, int corrected, int uncorrected);
  /*verilator no_inline_task*/
  logic [31:0] ce;
  logic [31:0] ue;
  apb_read(REG_CE_COUNT, ce);
  apb_read(REG_UE_COUNT, ue);
  if ((ce != 32'(corrected)) || (ue != 32'(uncorrected))) begin
    named_fail(name, $sformatf("CE_COUNT %0d UE_COUNT %0d, expected %0d and %0d", ce, ue,
                               corrected, uncorrected));
  end
endtask

task automatic expect_irq_status(string name, logic [31:0] mask, logic [31:0] value);
  /*verilator no_inline_task*/
  logic [31:0] data;
  apb_read(REG_IRQ_STATUS, data);
  if ((data & mask) != value) begin
    named_fail(name, $sformatf("IRQ_STATUS %08h, expected %08h under mask %08h", data, value, mask));
  end
endtask

// Counters, first error, interrupt bits and record queue back to empty
task automatic clear_error_log();
  /*verilator no_inline_task*/
  error_record_t records[$];
  read_records("error log clear", records);
  apb_write(REG_CE_COUNT, 32'h0);
  apb_write(REG_UE_COUNT, 32'h0);
  apb_write(REG_FIRST_ERR_INFO, 32'h8000_0000);
  apb_write(REG_IRQ_STATUS, 32'h3F);
endtask

// =============================================================================
// Addresses and arrays
// =============================================================================

// Line k of one L2 set of a slice (set A[18:10], tag from A[39:19] and A[7])
function automatic addr_t sector_line(int slice, int set, int k);
  /*verilator no_inline_task*/
  addr_t a;
  a = SECTOR_BASE + (addr_t'(k) << 19) + (addr_t'(set) << 10);
  a[9:8] = 2'(slice) ^ slice_of(a);
  return a;
endfunction

// Data words of every way of a set, bank {way[0], A[6]} and row {set, way[3:1]}
function automatic int zero_words_of_set(int slice, int set, output int total);
  /*verilator no_inline_task*/
  int zero;
  zero  = 0;
  total = 0;
  for (int bank = 0; bank < 4; bank++) begin
    for (int word = 0; word < 8; word++) begin
      for (int row = set * 8; row < set * 8 + 8; row++) begin
        total++;
        if (l2_data_peek(slice, bank, word, row) == '0) zero++;
      end
    end
  end
  return zero;
endfunction

// One bit of one data word of a resident line
function automatic bit flip_data_bit(addr_t line, int word);
  /*verilator no_inline_task*/
  int way;
  int bank;
  int row;
  logic [L2_WORD_W-1:0] mask;
  way = l2_find_way(line);
  if (way < 0) return 1'b0;
  bank = 2 * (way % 2) + (word / 8);
  row  = int'(line[18:10]) * 8 + way / 2;
  mask = '0;
  mask[$urandom_range(L2_WORD_W - 1)] = 1'b1;
  l2_data_poke(int'(slice_of(line)), bank, word % 8, row,
               l2_data_peek(int'(slice_of(line)), bank, word % 8, row) ^ mask);
  return 1'b1;
endfunction

function automatic bit zb_failed(int c, int uid);
  /*verilator no_inline_task*/
  bit err;
  `THB_ZB_GET(c, err, result_err[uid])
  return err;
endfunction

// Bytes the model knows must be in memory, and never-written bytes of a
// touched chunk must still hold their first value
function automatic void check_memory_line(string name, addr_t line);
  /*verilator no_inline_task*/
  for (int i = 0; i < 128; i++) begin
    addr_t a;
    a = line + addr_t'(i);
    if (model.hist.exists(a)) begin
      void'(model.final_check(a, mem_read(a)));
    end else if (model.init_value.exists(a) && (mem_read(a) != model.init_value[a])) begin
      named_fail(name, $sformatf("memory %010h holds %02h, never written, was %02h", a, mem_read(a),
                                 model.init_value[a]));
    end
  end
  named_model_errors(name);
endfunction

// =============================================================================
// Flush all and memory image
// =============================================================================

task automatic flush_image(string name, bit expect_failed_write = 1'b0);
  /*verilator no_inline_task*/
  logic [31:0] data;
  longint start;
  longint flush_stamp;
  addr_t known[$];
  settle(SCOPE_SYSTEM);
  start = cycle;
  flush_stamp = stamp();
  apb_write(REG_MAINT_CMD, 32'h8000_0003);
  data = '0;
  while (!data[1] && (cycle - start < FLUSH_BUDGET)) begin
    apb_read(REG_MAINT_STATUS, data);
    last_progress = cycle;
  end
  if (!data[1]) begin
    named_fail({name, ".flush"}, $sformatf("flush all not done in %0d cycles", FLUSH_BUDGET));
    return;
  end
  if (data[2] != expect_failed_write) begin
    named_fail({name, ".flush"}, $sformatf("flush all ends with MAINT_STATUS %08h", data));
  end
  model.flush_done(flush_stamp, stamp());
  apb_write(REG_MAINT_STATUS, 32'h6);
  apb_write(REG_IRQ_STATUS, 32'h8);
  model.drain();
  model.known_addresses(known);
  foreach (known[i]) void'(model.final_check(known[i], mem_read(known[i])));
  $display("[%0d] %s memory image: %0d bytes compared", cycle, name, known.size());
  named_model_errors({name, ".memory"});
endtask

// =============================================================================
// Sector ECC run
// =============================================================================

// One whole sector written by a back end into a line that is not in the L2,
// then the line evicted by cluster loads of its set, then a scrubber walk
// over lines that hold one written sector. The words of the other sectors
// hold the random contents of the array, with check bits that do not match.
task automatic sector_ecc_run();
  /*verilator no_inline_task*/
  addr_t victim[PORTS];
  addr_t partial[$];
  addr_t canary[PORTS];
  bit canary_seen[PORTS];
  int uid[$];
  int owner[$];
  int zero;
  int total;
  int flipped;
  int found;
  longint begun;
  error_record_t records[$];
  model.hold_errors = 1'b1;
  clear_error_log();

  // Random array contents, so unwritten words carry bad check bits
  phase = "sector ecc array contents";
  zero = 0;
  total = 0;
  for (int s = 0; s < PORTS; s++) begin
    for (int k = 0; k < 3; k++) begin
      int words;
      zero += zero_words_of_set(s, (k == 0) ? SECTOR_EVICT_SET + 8 * s : SECTOR_PARTIAL_SET + k - 1,
                                words);
      total += words;
    end
  end
  $display("[%0d] sector ecc: %0d of %0d data words of the sets read zero", cycle, zero, total);
  if (zero == total) begin
    named_fail("sector_ecc.random_ram",
               "every data word of the test sets reads zero, so the array did not start random (+verilator+rand+reset+2)");
  end

  // One sector of a line of each slice
  phase = "sector ecc write";
  for (int s = 0; s < PORTS; s++) begin
    addr_t sector;
    victim[s] = sector_line(s, SECTOR_EVICT_SET + 8 * s, 0);
    sector = victim[s] + addr_t'(32 * $urandom_range(3));
    if (l2_find_way(victim[s]) >= 0) begin
      named_fail("sector_ecc.install", $sformatf("line %010h is in the L2 before its write", victim[s]));
    end
    uid.push_back(zb_write(s, 0, sector, random_block(), '1));
    owner.push_back(s);
  end
  foreach (uid[i]) begin
    zb_wait(owner[i], uid[i]);
    if (zb_failed(owner[i], uid[i])) named_fail("sector_ecc.install", "sector write failed");
  end
  uid.delete();
  owner.delete();
  wait_cycles(ARRAY_SETTLE);
  for (int s = 0; s < PORTS; s++) begin
    if (l2_find_way(victim[s]) < 0) begin
      named_fail("sector_ecc.install", $sformatf("written line %010h not found in the L2", victim[s]));
    end
  end

  // Twenty other lines of each set, loaded by the cluster of the slice
  phase = "sector ecc eviction";
  for (int s = 0; s < PORTS; s++) begin
    for (int k = 1; k <= SECTOR_FILLERS; k++) begin
      uid.push_back(core_load(s, k % 16, sector_line(s, SECTOR_EVICT_SET + 8 * s, k), MTYPE_AGENT));
      owner.push_back(s);
    end
  end
  foreach (uid[i]) core_wait(owner[i], uid[i]);
  uid.delete();
  owner.delete();
  for (int s = 0; s < PORTS; s++) begin
    if (l2_find_way(victim[s]) >= 0) begin
      for (int k = SECTOR_FILLERS + 1; k <= SECTOR_FILLERS + SECTOR_EXTRA_FILLERS; k++) begin
        uid.push_back(core_load(s, k % 16, sector_line(s, SECTOR_EVICT_SET + 8 * s, k), MTYPE_AGENT));
        owner.push_back(s);
      end
    end
  end
  foreach (uid[i]) core_wait(owner[i], uid[i]);
  uid.delete();
  owner.delete();
  for (int s = 0; s < PORTS; s++) begin
    if (l2_find_way(victim[s]) >= 0) begin
      named_fail("sector_ecc.evicted", $sformatf("line %010h still in the L2 after %0d loads of its set",
                                                 victim[s], SECTOR_FILLERS + SECTOR_EXTRA_FILLERS));
    end
  end
  wait_cycles(WRITE_BACK_WAIT);
  named_model_errors("sector_ecc.model");

  phase = "sector ecc eviction checks";
  expect_no_records("sector_ecc.evict_record");
  expect_counts("sector_ecc.evict_count", 0, 0);
  expect_irq_status("sector_ecc.evict_irq", 32'hFFFF_FFFF, 32'h0);
  model.drain();
  for (int s = 0; s < PORTS; s++) check_memory_line("sector_ecc.evict_memory", victim[s]);
  clear_error_log();

  // Two lines of each slice with one written sector, and a clean canary line
  // with a single-bit word in a later set. The walk goes in {set, way}
  // order from line 0, so the canary's record comes after the walk has read
  // both written lines.
  phase = "sector ecc scrub set-up";
  for (int s = 0; s < PORTS; s++) begin
    for (int k = 0; k < 2; k++) begin
      addr_t line;
      line = sector_line(s, SECTOR_PARTIAL_SET + k, 0);
      partial.push_back(line);
      uid.push_back(zb_write(s, 0, line + addr_t'(32 * $urandom_range(3)), random_block(), '1));
      owner.push_back(s);
    end
  end
  foreach (uid[i]) zb_wait(owner[i], uid[i]);
  uid.delete();
  owner.delete();
  for (int s = 0; s < PORTS; s++) begin
    canary[s] = sector_line(s, SECTOR_CANARY_SET, 0);
    canary_seen[s] = 1'b0;
    uid.push_back(core_load(s, 1, canary[s], MTYPE_AGENT));
    uid.push_back(core_load(s, 1, canary[s] + 64, MTYPE_AGENT));
    owner.push_back(s);
    owner.push_back(s);
  end
  foreach (uid[i]) core_wait(owner[i], uid[i]);
  uid.delete();
  owner.delete();
  wait_cycles(ARRAY_SETTLE);
  flipped = 0;
  for (int s = 0; s < PORTS; s++) begin
    if (flip_data_bit(canary[s], $urandom_range(15))) flipped++;
    else named_fail("sector_ecc.canary", $sformatf("canary line %010h not found in the L2", canary[s]));
  end
  foreach (partial[i]) begin
    if (l2_find_way(partial[i]) < 0) begin
      named_fail("sector_ecc.install", $sformatf("written line %010h not found in the L2", partial[i]));
    end
  end

  phase = "sector ecc scrub";
  apb_write(REG_SCRUB_CTRL, {24'(SECTOR_SCRUB_INTERVAL), 8'h01});
  begun = cycle;
  found = 0;
  while ((found < flipped) && (cycle - begun < SECTOR_SCRUB_BUDGET)) begin
    wait_cycles(256);
    read_records("sector_ecc.scrub_record", records);
    foreach (records[i]) begin
      bit matched;
      matched = 1'b0;
      for (int s = 0; s < PORTS; s++) begin
        if ((records[i].info[27:24] == 4'd13) && !records[i].info[30] &&
            (int'(records[i].info[19:16]) == s) && (records[i].addr[39:7] == canary[s][39:7]) &&
            !canary_seen[s]) begin
          canary_seen[s] = 1'b1;
          matched = 1'b1;
          found++;
        end
      end
      if (!matched) named_fail("sector_ecc.scrub_record", {"record with nothing injected: ",
                                                            record_text(records[i])});
    end
    records.delete();
    last_progress = cycle;
  end
  wait_cycles(512);
  apb_write(REG_SCRUB_CTRL, 32'h0);
  expect_no_records("sector_ecc.scrub_record");
  $display("[%0d] sector ecc: scrubber found %0d of %0d canaries in %0d cycles", cycle, found,
           flipped, cycle - begun);
  if (found < PORTS) begin
    named_fail("sector_ecc.canary", $sformatf(
               "scrubber logged %0d of %0d canaries in %0d cycles, so the written lines were not all walked",
               found, PORTS, SECTOR_SCRUB_BUDGET));
  end
  expect_counts("sector_ecc.scrub_count", found, 0);
  expect_irq_status("sector_ecc.scrub_irq", 32'h0000_0006, 32'h0);
  named_model_errors("sector_ecc.model");
  clear_error_log();

  // Every written sector through a flush, and the memory image
  phase = "sector ecc flush";
  flush_image("sector_ecc");
  expect_no_records("sector_ecc.flush_record");
  expect_counts("sector_ecc.flush_count", 0, 0);
  expect_irq_status("sector_ecc.flush_irq", 32'h0000_0007, 32'h0);
  model.hold_errors = 1'b0;
endtask

// =============================================================================
// Sector traffic run
// =============================================================================

// Back-end sector writes and reads and cluster loads and stores over a few
// sets that hold more lines than the L2 has ways, with nothing injected
task automatic sector_traffic_run();
  /*verilator no_inline_task*/
  addr_t pool[$];
  int per_cluster;
  int issued[CLUSTERS];
  bit more;
  per_cluster = 300;
  void'($value$plusargs("sector_ops=%d", per_cluster));
  model.hold_errors = 1'b1;
  clear_error_log();
  for (int s = 0; s < PORTS; s++) begin
    for (int set = 0; set < SECTOR_TRAFFIC_SETS; set++) begin
      for (int k = 0; k < SECTOR_TRAFFIC_TAGS; k++) begin
        pool.push_back(sector_line(s, SECTOR_TRAFFIC_SET + 64 * set, k));
      end
    end
  end

  phase = "sector traffic";
  random_setup(1'b1);
  foreach (issued[c]) issued[c] = 0;
  more = 1'b1;
  while (more) begin
    @(posedge clk);
    more = 1'b0;
    for (int c = 0; c < CLUSTERS; c++) begin
      addr_t line;
      int pick;
      if (issued[c] >= per_cluster) continue;
      more = 1'b1;
      if (core_queued(c) < 4) begin
        line = pool[$urandom_range(pool.size() - 1)] + addr_t'(64 * $urandom_range(1));
        if ($urandom_range(3) != 0) void'(core_load(c, $urandom_range(15), line, MTYPE_AGENT));
        else void'(core_store(c, $urandom_range(15), line, random_mask(), random_chunk(), MTYPE_AGENT));
        issued[c]++;
      end
      if ((zb_queued(c) < 2) && ($urandom_range(1) == 0)) begin
        block_mask_t strb;
        line = pool[$urandom_range(pool.size() - 1)] + addr_t'(32 * $urandom_range(3));
        pick = $urandom_range(9);
        strb = (pick < 6) ? '1 : random_strobes();
        if (pick < 8) void'(zb_write(c, 0, line, random_block(), strb));
        else void'(zb_read(c, (pick == 8) ? 0 : 2, line));
      end
    end
  end
  wait_all_idle();
  random_setup(1'b0);
  wait_cycles(WRITE_BACK_WAIT);
  named_model_errors("sector_traffic.model");

  phase = "sector traffic checks";
  expect_no_records("sector_traffic.record");
  expect_counts("sector_traffic.count", 0, 0);
  expect_irq_status("sector_traffic.irq", 32'hFFFF_FFFF, 32'h0);
  clear_error_log();
  flush_image("sector_traffic");
  expect_no_records("sector_traffic.flush_record");
  expect_counts("sector_traffic.flush_count", 0, 0);
  expect_irq_status("sector_traffic.flush_irq", 32'h0000_0007, 32'h0);
  model.hold_errors = 1'b0;
endtask

// =============================================================================
// Metadata flush failure run
// =============================================================================

function automatic void meta_memory_write(addr_t addr, logic [7:0] value);
  /*verilator no_inline_task*/
  case (addr[7:6])
    2'd0: g_port[0].u_mem.backdoor_write(addr, value);
    2'd1: g_port[1].u_mem.backdoor_write(addr, value);
    2'd2: g_port[2].u_mem.backdoor_write(addr, value);
    default: g_port[3].u_mem.backdoor_write(addr, value);
  endcase
endfunction

// Metadata line of slice s is carried by memory port s
task automatic meta_write_errors(int slice, addr_t line, int count);
  /*verilator no_inline_task*/
  case (slice)
    0: g_port[0].u_mem.inject_error(line, 1'b1, count, 2'b10);
    1: g_port[1].u_mem.inject_error(line, 1'b1, count, 2'b10);
    2: g_port[2].u_mem.inject_error(line, 1'b1, count, 2'b10);
    default: g_port[3].u_mem.inject_error(line, 1'b1, count, 2'b10);
  endcase
endtask

task automatic meta_clear_errors(int slice);
  /*verilator no_inline_task*/
  case (slice)
    0: g_port[0].u_mem.clear_injections();
    1: g_port[1].u_mem.clear_injections();
    2: g_port[2].u_mem.clear_injections();
    default: g_port[3].u_mem.clear_injections();
  endcase
endtask

// A D32F surface written whole by the back ends with one value per block, so
// every block compresses and its code changes. Every write to the metadata
// line of one slice is answered with SLVERR, then flush all.
task automatic meta_flush_fail_run();
  /*verilator no_inline_task*/
  addr_t meta;
  addr_t line;
  logic [15:0] entry;
  logic [31:0] data;
  logic [31:0] valid;
  int slice;
  int blocks;
  int uid[$];
  int owner[$];
  int matched;
  int attempts;
  logic [31:0] retries;
  bit quarantined;
  longint start;
  error_record_t records[$];
  model.hold_errors = 1'b1;
  clear_error_log();
  meta = META_BASE + addr_t'(META_FLUSH_SURFACE) * META_STRIDE;
  blocks = META_FLUSH_PITCH * META_FLUSH_HEIGHT;

  // Codes start as RAW, then the entry, control last
  phase = "metadata flush failure set-up";
  for (int i = 0; i < 256; i++) meta_memory_write(meta + addr_t'(i), 8'h00);
  entry = REG_SURFACE + 16'(META_FLUSH_SURFACE * 32);
  apb_write(entry + 16'h04, {META_FLUSH_BASE[31:16], 16'h0000});
  apb_write(entry + 16'h08, {24'd0, META_FLUSH_BASE[39:32]});
  apb_write(entry + 16'h0C, {4'd0, 12'(META_FLUSH_HEIGHT), 4'd0, 12'(META_FLUSH_PITCH)});
  apb_write(entry + 16'h10, 32'h3F80_0000);
  apb_write(entry + 16'h14, {meta[31:8], 8'h00});
  apb_write(entry + 16'h18, {24'd0, meta[39:32]});
  apb_write(entry + 16'h00, META_FLUSH_CTRL);
  model.set_surface(META_FLUSH_SURFACE, META_FLUSH_CTRL, META_FLUSH_BASE, META_FLUSH_PITCH,
                    META_FLUSH_HEIGHT);

  phase = "metadata flush failure writes";
  for (int b = 0; b < blocks; b++) begin
    block_t value;
    logic [31:0] word;
    word = 32'h3E80_0000 + 32'($urandom_range(32'h00FF_FFFF));
    for (int i = 0; i < 64; i++) value[32*i+:32] = word;
    uid.push_back(zb_write(b % CLUSTERS, 3, META_FLUSH_BASE + (addr_t'(b) << 8), value, '1));
    owner.push_back(b % CLUSTERS);
  end
  foreach (uid[i]) zb_wait(owner[i], uid[i]);
  uid.delete();
  owner.delete();

  // Codes of blocks g with slice-local index j < 128 sit in the line at
  // meta + slice * 64 (interface datasheet, Depth Surfaces)
  slice = $urandom_range(PORTS - 1);
  line = meta + addr_t'(64 * slice);
  meta_write_errors(slice, line, META_FLUSH_COUNT);
  for (int b = 0; b < blocks; b++) begin
    addr_t block;
    block = META_FLUSH_BASE + (addr_t'(b) << 8);
    if (int'(slice_of(block)) == slice) begin
      model.taint_line(block);
      model.taint_line(block + 128);
    end
  end
  $display("[%0d] metadata flush failure: slice %0d, metadata line %010h", cycle, slice, line);

  phase = "metadata flush failure flush";
  wait_all_idle();
  start = cycle;
  apb_write(REG_MAINT_CMD, 32'h8000_0003);
  data = '0;
  while (!data[1] && (cycle - start < FLUSH_BUDGET)) begin
    apb_read(REG_MAINT_STATUS, data);
    last_progress = cycle;
  end
  $display("[%0d] metadata flush failure: MAINT_STATUS %08h after %0d cycles", cycle, data,
           cycle - start);
  if (data != 32'h6) begin
    named_fail("meta_flush_fail.status",
               $sformatf("flush all ends with MAINT_STATUS %08h, expected 00000006", data));
  end
  meta_clear_errors(slice);

  phase = "metadata flush failure checks";
  // Each attempt that is retried may log a corrected record of its own
  read_records("meta_flush_fail.record", records);
  apb_read(REG_MEM_RETRY, retries);
  matched = 0;
  attempts = 0;
  foreach (records[i]) begin
    bit same;
    same = (records[i].info[27:24] == 4'd8) && (int'(records[i].info[19:16]) == slice) &&
        (records[i].addr[39:7] == line[39:7]);
    if (same && records[i].info[30]) matched++;
    else if (same) attempts++;
    else named_fail("meta_flush_fail.record", {"record of no injected error: ", record_text(records[i])});
  end
  if ((matched != 1) || (attempts > int'(retries[3:0]))) begin
    named_fail("meta_flush_fail.record", $sformatf(
               "%0d uncorrected and %0d corrected records of source 8 for metadata line %010h, expected 1 and at most %0d",
               matched, attempts, line, retries[3:0]));
  end
  expect_counts("meta_flush_fail.count", attempts, 1);
  expect_irq_status("meta_flush_fail.irq", 32'h0000_000E, 32'h0000_000A);

  quarantined = 1'b0;
  apb_read(REG_QUAR_BASE + 16'(slice * 256), valid);
  for (int i = 0; i < 16; i++) begin
    logic [31:0] low;
    logic [31:0] high;
    if (!valid[i]) continue;
    apb_read(REG_QUAR_BASE + 16'(slice * 256 + 16'h80 + 8 * i), low);
    apb_read(REG_QUAR_BASE + 16'(slice * 256 + 16'h84 + 8 * i), high);
    if (!low[0] && ({high[7:0], low[31:7]} == line[39:7])) quarantined = 1'b1;
    if (!low[0] && low[1] && ({high[7:0], low[31:8]} == line[39:8])) quarantined = 1'b1;
  end
  if (!quarantined) begin
    named_fail("meta_flush_fail.quarantine", $sformatf(
               "no quarantine entry of slice %0d names metadata line %010h (QUAR_VALID %08h)",
               slice, line, valid));
  end

  // Blocks of the other slices come back from memory with their data
  phase = "metadata flush failure read-back";
  for (int b = 0; b < blocks; b++) begin
    addr_t block;
    block = META_FLUSH_BASE + (addr_t'(b) << 8);
    if (int'(slice_of(block)) == slice) continue;
    uid.push_back(zb_read(b % CLUSTERS, 3, block));
    owner.push_back(b % CLUSTERS);
  end
  foreach (uid[i]) zb_wait(owner[i], uid[i]);
  model.drain();
  named_model_errors("meta_flush_fail.model");
  apb_write(REG_QUAR_BASE + 16'(slice * 256) + 16'h04, 32'h8000_FFFF);
  model.hold_errors = 1'b0;
endtask

// =============================================================================
// Reset pulse run
// =============================================================================

task automatic expect_reset_registers(string name);
  /*verilator no_inline_task*/
  logic [15:0] plain[$];
  logic [31:0] data;
  plain = '{16'h0000, 16'h0004, 16'h0100, 16'h0104, 16'h0108, 16'h010C, 16'h0200, 16'h0204,
            16'h0208, 16'h020C, 16'h0210, 16'h0214, 16'h0300, 16'h0304, 16'h0308, 16'h030C,
            16'h0310, 16'h0314, 16'h0318, 16'h0320, 16'h0324, 16'h0328, 16'h032C};
  foreach (plain[i]) begin
    apb_read(plain[i], data);
    if (data != reset_value(plain[i])) begin
      named_fail(name, $sformatf("register %04h reads %08h after reset, expected %08h", plain[i],
                                 data, reset_value(plain[i])));
    end
  end
  apb_read(REG_STATUS, data);
  if (data != 32'h1) named_fail(name, $sformatf("STATUS reads %08h after INIT_DONE", data));
  for (int s = 0; s < PORTS; s++) begin
    apb_read(REG_QUAR_BASE + 16'(s * 256), data);
    if (data != 0) named_fail(name, $sformatf("QUAR_VALID of slice %0d reads %08h", s, data));
  end
endtask

// rst_n is driven low just after one rising edge and high just after the
// next, so the block sees it low at exactly that one edge
task automatic reset_pulse();
  /*verilator no_inline_task*/
  logic [31:0] data;
  longint released;
  int low_before;
  phase = "reset pulse";
  low_before = reset_low_edges;
  rst_n <= 1'b0;
  @(posedge clk);
  init_seen = 1'b0;
  first_ready = -1;
  status_zero_edge = -1;
  model.reset(stamp());
  rst_n <= 1'b1;
  released = cycle;
  data = '0;
  while (!data[0] && (cycle - released <= INIT_LIMIT + 8)) begin
    apb_read(REG_STATUS, data);
    if (!data[0]) last_not_ready_status = cycle;
  end
  if (reset_low_edges - low_before != 1) begin
    named_fail("reset_pulse.length", $sformatf("rst_n was low at %0d rising edges",
                                               reset_low_edges - low_before));
  end
  if (!data[0]) begin
    named_fail("reset_pulse.init_done", $sformatf("STATUS.INIT_DONE not set %0d cycles after reset",
                                                  cycle - released));
    $fatal(1, "no INIT_DONE after a one-cycle reset");
  end
  init_seen = 1'b1;
  $display("[%0d] INIT_DONE read %0d cycles after a one-cycle reset", cycle, cycle - released);
  if ((first_ready >= 0) && (first_ready < status_zero_edge - 1)) begin
    named_fail("reset_pulse.ready", $sformatf(
               "a client port was ready at cycle %0d (%s), STATUS.INIT_DONE still read 0 at %0d",
               first_ready, first_ready_port, status_zero_edge));
  end
  expect_reset_registers("reset_pulse.registers");
  last_progress = cycle;
endtask

task automatic reset_pulse_run();
  /*verilator no_inline_task*/
  model.hold_errors = 1'b1;
  for (int round = 0; round < PULSE_ROUNDS; round++) begin
    int cycles;
    int waited;

    // Full-rate traffic, and the pulse in a cycle with a response at a
    // client port, so that responses and credits are in flight inside
    phase = $sformatf("reset pulse round %0d traffic", round);
    random_setup(1'b0);
    cycles = 100 + $urandom_range(1400);
    waited = 0;
    while ((waited < cycles) || (((s_core_rsp_valid | s_zb_rsp_valid) == '0) &&
                                 (waited < cycles + PULSE_ALIGN))) begin
      @(posedge clk);
      waited++;
      for (int c = 0; c < CLUSTERS; c++) begin
        if (core_queued(c) < 4) random_core_op(c, 1'b0);
        if ((zb_queued(c) < 2) && ($urandom_range(3) == 0)) random_zb_op(c);
      end
    end
    named_model_errors("reset_pulse.model");
    $display("[%0d] reset pulse %0d after %0d cycles of traffic", cycle, round, waited);
    reset_pulse();
    random_traffic(traffic(150), 1'b1, 1'b0);
    named_model_errors("reset_pulse.model");
  end
  flush_image("reset_pulse");
  model.hold_errors = 1'b0;
endtask
