// =============================================================================
// tb_top_hazard_phases.svh
// Ordering, atomic, barrier and poison hazards
// =============================================================================

// =============================================================================
// Constants and state
// =============================================================================

localparam addr_t HAZARD_AGENT_BASE = 40'h00_B000_0000;
localparam addr_t HAZARD_SYSTEM_BASE = 40'h00_B800_0000;

// Memory latency of the run, and the fill hold of the mid-fill and poison cases
localparam int HAZARD_READ_LATENCY = 40;
localparam int HAZARD_WRITE_LATENCY = 20;
localparam int HAZARD_FILL_HOLD = 400;

// A system barrier waits for the memory writes and atomics its slice decided
// before the barrier's epoch began. The atomics that can belong to that epoch
// are those driven before the release plus EPOCH_ENTRY cycles, and the
// release may respond ACK_ALLOWANCE cycles after the last of them.
localparam int BARRIER_RELEASES = 3;
localparam int STREAM_OUTSTANDING = 4;
localparam int EPOCH_ENTRY = 200;
localparam int ACK_ALLOWANCE = 400;

// Timed-out memory atomic
localparam int HAZARD_TIMEOUT_UNITS = 4;
localparam int HAZARD_TIMEOUT_HOLD = 3 * HAZARD_TIMEOUT_UNITS * 64;
localparam logic [31:0] MEM_TIMEOUT_RESET = 32'h0000_0040;

// Counters, and the hold of the first line's fill or atomic
localparam int COUNTER_LINES = 4;
localparam int COUNTER_HOLD = 3000;

int hazard_mark;
int hazard_failed_cases;
int hazard_cases_run;
string hazard_only = "";
string hazard_summary[$];
bit hazard_stream_stop;
longint hazard_stream_issued;
addr_t hazard_stream_lines[$];
int hazard_stream_uids[CLUSTERS][$];
record_t hazard_found[$];

// AXI transactions to one watched line
logic [32:0] hazard_watch = '1;
int hazard_watch_reads;
int hazard_watch_writes;
int hazard_watch_atomics;
longint hazard_watch_first_read;
longint hazard_watch_first_atomic;

always @(posedge clk) begin
  if (rst_n && (hazard_watch != '1)) begin
    for (int p = 0; p < PORTS; p++) begin
      if (m_axi_arvalid[p] && m_axi_arready[p] && (m_axi_araddr[40*p+7+:33] == hazard_watch)) begin
        hazard_watch_reads++;
        if (hazard_watch_first_read < 0) hazard_watch_first_read = cycle;
      end
      if (m_axi_awvalid[p] && m_axi_awready[p] && (m_axi_awaddr[40*p+7+:33] == hazard_watch)) begin
        if (m_axi_awatop[6*p+:6] != 6'd0) begin
          hazard_watch_atomics++;
          if (hazard_watch_first_atomic < 0) hazard_watch_first_atomic = cycle;
        end else begin
          hazard_watch_writes++;
        end
      end
    end
  end
end

function automatic void hazard_watch_line(addr_t addr);
  /*verilator no_inline_task*/
  hazard_watch = addr[39:7];
  hazard_watch_reads = 0;
  hazard_watch_writes = 0;
  hazard_watch_atomics = 0;
  hazard_watch_first_read = -1;
  hazard_watch_first_atomic = -1;
endfunction


// =============================================================================
// Helpers
// =============================================================================

function automatic bit core_done(int c, int uid);
  /*verilator no_inline_task*/
  bit done;
  `THB_CORE_GET(c, done, result_done.exists(uid))
  return done;
endfunction

// A fence whose ignored address field names a chosen line
function automatic int core_fence_at(int c, int wave, int scope, int sem, addr_t addr);
  /*verilator no_inline_task*/
  int uid;
  `THB_CORE_GET(c, uid, send(OP_FENCE, scope, sem, MTYPE_AGENT, wave, addr, '0, '0))
  return uid;
endfunction

function automatic bit core_driven(int c, int uid);
  /*verilator no_inline_task*/
  bit driven;
  `THB_CORE_GET(c, driven, first_valid.exists(uid))
  return driven;
endfunction

// Cycle counts of the cluster models, which all count the same cycles
function automatic longint core_first_valid(int c, int uid);
  /*verilator no_inline_task*/
  longint value;
  `THB_CORE_GET(c, value, first_valid[uid])
  return value;
endfunction

function automatic longint core_now(int c);
  /*verilator no_inline_task*/
  longint value;
  `THB_CORE_GET(c, value, cycle)
  return value;
endfunction

function automatic longint core_responded(int c, int uid);
  return core_first_valid(c, uid) + core_latency(c, uid) + 1;
endfunction

function automatic addr_t hazard_base(int mtype);
  return (mtype == MTYPE_SYSTEM) ? HAZARD_SYSTEM_BASE : HAZARD_AGENT_BASE;
endfunction

function automatic logic [63:0] memory_word(addr_t addr, int bytes);
  /*verilator no_inline_task*/
  logic [63:0] value;
  value = '0;
  for (int i = 0; i < bytes; i++) value[8*i+:8] = mem_read(addr + addr_t'(i));
  return value;
endfunction

function automatic logic [63:0] initial_word(addr_t addr, int bytes);
  /*verilator no_inline_task*/
  logic [63:0] value;
  value = '0;
  for (int i = 0; i < bytes; i++) value[8*i+:8] = model.initial_of(addr + addr_t'(i));
  return value;
endfunction

// With +hazard_only=NAME one case runs alone
function automatic bit hazard_selected(string name);
  /*verilator no_inline_task*/
  if ((hazard_only != "") && (hazard_only != name)) return 1'b0;
  hazard_cases_run++;
  return 1'b1;
endfunction

task automatic hazard_begin(string name);
  /*verilator no_inline_task*/
  wait_all_idle();
  phase = {"hazard ", name};
  hazard_mark = check_errors.size();
  model.held_errors.delete();
endtask

task automatic hazard_end(string name);
  /*verilator no_inline_task*/
  int failed;
  wait_all_idle();
  wait_cycles(4);
  foreach (model.held_errors[i]) check_fail({"model: ", model.held_errors[i]});
  model.held_errors.delete();
  failed = check_errors.size() - hazard_mark;
  if (failed != 0) hazard_failed_cases++;
  hazard_summary.push_back($sformatf("HAZARD %-26s %s", name, (failed == 0) ? "PASSED" :
                                     $sformatf("FAILED (%0d checks)", failed)));
  $display("[%0d] %s", cycle, hazard_summary[$]);
endtask

// Every record in the queue, read and popped
task automatic hazard_take_records();
  /*verilator no_inline_task*/
  round_records.delete();
  round_dropped = 0;
  drain_records();
  hazard_found = round_records;
  round_records.delete();
  if (round_dropped != 0) check_fail($sformatf("%0d error records dropped", round_dropped));
  round_dropped = 0;
endtask

// =============================================================================
// 1. Atomics on a line mid-fill, then loads from a third cluster
// =============================================================================

// Cluster 0 misses on the line and the memory model holds its fill. Clusters 1
// and 4 add to a word of the line while the fill waits. Once both atomics are
// acknowledged, cluster 2 loads the line plain and after an agent acquire,
// and cluster 3 after a system acquire; both acquired loads must return the
// two sums.
task automatic hazard_mid_fill_one(int mtype, int miss_scope, int delay, int k);
  /*verilator no_inline_task*/
  addr_t x;
  int miss;
  int first;
  int second;
  int uid;
  logic [31:0] start;
  logic [31:0] want;
  logic [31:0] value;
  logic [31:0] operand_a;
  logic [31:0] operand_b;
  x = line_in_slice(hazard_base(mtype), k % 4, k) + addr_t'(4 * (k % 16));
  operand_a = 32'h0001_0000 + 32'(k);
  operand_b = 32'h0100_0000 + 32'(16 * k);
  mem_stall(x, 1'b0, 1, HAZARD_FILL_HOLD);
  miss = core_load(0, 1, x, mtype, miss_scope);
  wait_cycles(delay);
  first = core_atomic(1, 2, x, AMO_ADD, 0, 64'(operand_a), 0, mtype, SCOPE_AGENT, 0);
  wait_cycles(3);
  second = core_atomic(4, 2, x, AMO_ADD, 0, 64'(operand_b), 0, mtype, SCOPE_AGENT, 0);
  core_wait(1, first);
  core_wait(4, second);
  start = 32'(initial_word(x, 4));
  want  = start + operand_a + operand_b;
  if (core_err(1, first) || core_err(4, second)) begin
    check_fail($sformatf("atomic on %010h mid-fill answered with an error", x));
  end

  uid = core_load(2, 3, x, mtype, SCOPE_AGENT);
  core_wait(2, uid);
  fence_wait(2, 3, SCOPE_AGENT, 1);
  load_wait(2, 3, x, mtype, value);
  if (value != want) begin
    check_fail($sformatf(
               "mtype %0d miss scope %0d delay %0d: load of %010h after an agent acquire read %08h, both atomics give %08h",
               mtype, miss_scope, delay, x, value, want));
  end
  fence_wait(3, 3, SCOPE_SYSTEM, 1);
  load_wait(3, 3, x, mtype, value, (mtype == MTYPE_SYSTEM) ? SCOPE_SYSTEM : SCOPE_AGENT);
  if (value != want) begin
    check_fail($sformatf(
               "mtype %0d miss scope %0d delay %0d: load of %010h after a system acquire read %08h, both atomics give %08h",
               mtype, miss_scope, delay, x, value, want));
  end
  core_wait(0, miss);
endtask

task automatic hazard_mid_fill();
  /*verilator no_inline_task*/
  int k;
  int delays[3];
  delays = '{4, 40, 160};
  hazard_begin("atomic_mid_fill");
  k = 0;
  for (int mtype = 0; mtype < 2; mtype++) begin
    for (int miss_scope = SCOPE_AGENT; miss_scope <= SCOPE_SYSTEM; miss_scope++) begin
      for (int d = 0; d < 3; d++) begin
        hazard_mid_fill_one(mtype, miss_scope, delays[d], k);
        k++;
      end
    end
  end
  hazard_end("atomic_mid_fill");
endtask

// =============================================================================
// 2. System barrier progress under a stream of atomics to one slice
// =============================================================================

// Clusters 0 to 6 keep their request ports full of atomics to eight lines of
// slice 1 on system-coherent pages, at agent and system scope, every one of
// them an AXI5 atomic
task automatic hazard_atomic_stream();
  /*verilator no_inline_task*/
  fork
    begin
      int outstanding[CLUSTERS][$];
      while (!hazard_stream_stop) begin
        @(posedge clk);
        for (int c = 0; c < CLUSTERS - 1; c++) begin
          for (int i = outstanding[c].size() - 1; i >= 0; i--) begin
            if (core_done(c, outstanding[c][i])) outstanding[c].delete(i);
          end
          if ((outstanding[c].size() < STREAM_OUTSTANDING) && (core_queued(c) < 2)) begin
            addr_t a;
            int uid;
            a = hazard_stream_lines[$urandom_range(hazard_stream_lines.size() - 1)] +
                addr_t'(8 * $urandom_range(7));
            uid = core_atomic(c, $urandom_range(WAVES - 1), a,
                              ($urandom_range(1) != 0) ? AMO_ADD : AMO_XOR, 0, 64'($urandom), 0,
                              MTYPE_SYSTEM,
                              ($urandom_range(1) != 0) ? SCOPE_SYSTEM : SCOPE_AGENT, 0);
            outstanding[c].push_back(uid);
            hazard_stream_uids[c].push_back(uid);
            hazard_stream_issued++;
          end
        end
      end
    end
  join_none
endtask

// One system store-release from cluster 7 while the stream runs. The wait
// ends at the release's response, or once every stream atomic of the
// release's epoch has responded and ACK_ALLOWANCE cycles have passed.
task automatic hazard_release_in_stream(int r, addr_t target, inout longint worst);
  /*verilator no_inline_task*/
  int uid;
  int set_cluster[$];
  int set_uid[$];
  longint driven_at;
  longint epoch_last;
  longint latency;
  bit epoch_done;
  uid = core_store_word(CLUSTERS - 1, 0, target, 64'(32'h5EED_0000 + r), 4, MTYPE_SYSTEM,
                        SCOPE_SYSTEM, 2);
  while (!core_driven(CLUSTERS - 1, uid)) @(posedge clk);
  driven_at = core_first_valid(CLUSTERS - 1, uid);
  while (!core_done(CLUSTERS - 1, uid) && (core_now(CLUSTERS - 1) < driven_at + EPOCH_ENTRY)) begin
    @(posedge clk);
  end
  for (int c = 0; c < CLUSTERS - 1; c++) begin
    foreach (hazard_stream_uids[c][i]) begin
      int u;
      u = hazard_stream_uids[c][i];
      if (core_driven(c, u) && (core_first_valid(c, u) < driven_at + EPOCH_ENTRY) &&
          (!core_done(c, u) || (core_responded(c, u) >= driven_at))) begin
        set_cluster.push_back(c);
        set_uid.push_back(u);
      end
    end
  end

  epoch_done = 1'b0;
  epoch_last = driven_at;
  while (!core_done(CLUSTERS - 1, uid)) begin
    epoch_done = 1'b1;
    epoch_last = driven_at;
    foreach (set_uid[i]) begin
      if (!core_done(set_cluster[i], set_uid[i])) epoch_done = 1'b0;
      else if (core_responded(set_cluster[i], set_uid[i]) > epoch_last) begin
        epoch_last = core_responded(set_cluster[i], set_uid[i]);
      end
    end
    if (epoch_done && (core_now(CLUSTERS - 1) > epoch_last + ACK_ALLOWANCE)) break;
    @(posedge clk);
    last_progress = cycle;
  end
  if (!core_done(CLUSTERS - 1, uid)) begin
    check_fail($sformatf(
               "system store-release %0d to %010h: no response %0d cycles after the last of the %0d atomics that can share its epoch (%0d cycles after issue)",
               r, target, core_now(CLUSTERS - 1) - epoch_last, set_uid.size(),
               core_now(CLUSTERS - 1) - driven_at));
    hazard_stream_stop = 1'b1;
    core_wait(CLUSTERS - 1, uid);
    wait_cycles(2);
    hazard_stream_stop = 1'b0;
    hazard_atomic_stream();
  end
  latency = core_latency(CLUSTERS - 1, uid);
  if (latency > worst) worst = latency;
  if (core_err(CLUSTERS - 1, uid)) check_fail($sformatf("store-release to %010h failed", target));
  $display("[%0d] system store-release %0d to %010h: %0d cycles, %0d open atomics could share its epoch, %0d stream atomics issued",
           cycle, r, target, latency, set_uid.size(), hazard_stream_issued);
endtask

task automatic hazard_barrier_progress();
  /*verilator no_inline_task*/
  addr_t targets[BARRIER_RELEASES];
  longint worst;
  hazard_begin("system_barrier_progress");
  hazard_stream_lines.delete();
  for (int c = 0; c < CLUSTERS; c++) hazard_stream_uids[c].delete();
  for (int k = 0; k < 8; k++) begin
    hazard_stream_lines.push_back(line_in_slice(HAZARD_SYSTEM_BASE + 40'h100_0000, 1, k));
  end
  targets[0] = line_in_slice(HAZARD_SYSTEM_BASE + 40'h110_0000, 3, 0);
  targets[1] = line_in_slice(HAZARD_SYSTEM_BASE + 40'h110_0000, 1, 1);
  targets[2] = line_in_slice(HAZARD_SYSTEM_BASE + 40'h110_0000, 0, 2);
  hazard_stream_stop = 1'b0;
  hazard_stream_issued = 0;
  hazard_atomic_stream();
  wait_cycles(300);
  worst = 0;
  for (int r = 0; r < BARRIER_RELEASES; r++) begin
    hazard_release_in_stream(r, targets[r], worst);
    wait_cycles(100);
  end
  hazard_stream_stop = 1'b1;
  wait_all_idle();
  $display("FIGURE hazard_release_cycles_worst %0d", worst);
  hazard_end("system_barrier_progress");
endtask


// =============================================================================
// 3. Timed-out AXI5 atomic, then a load and a store to its line
// =============================================================================

task automatic hazard_atomic_timeout();
  /*verilator no_inline_task*/
  addr_t x;
  addr_t line;
  int slice;
  int amo;
  int load_agent;
  int load_system;
  int store;
  int again;
  int index;
  bit whole;
  bit timeout_seen;
  longint begun;
  logic [31:0] valid;
  hazard_begin("atomic_timeout_quarantine");
  x = line_in_slice(HAZARD_SYSTEM_BASE + 40'h200_0000, 2, 0) + 40'h10;
  line = (x >> 7) << 7;
  slice = int'(slice_of(x));
  hazard_take_records();
  apb_write(REG_MEM_TIMEOUT, 32'(HAZARD_TIMEOUT_UNITS));
  model.taint_line(x);

  // Read data and write response both held past the timeout
  mem_hold(slice, "r", 1'b1);
  mem_hold(slice, "b", 1'b1);
  amo = core_atomic(0, 0, x, AMO_ADD, 0, 64'h11, 0, MTYPE_SYSTEM, SCOPE_SYSTEM, 0);
  begun = cycle;
  while (!core_done(0, amo) && (cycle - begun < HAZARD_TIMEOUT_HOLD)) @(posedge clk);
  mem_hold(slice, "r", 1'b0);
  mem_hold(slice, "b", 1'b0);
  core_wait(0, amo);
  if (!core_err(0, amo)) begin
    check_fail($sformatf("system atomic to %010h with its responses held %0d cycles returned no error",
                         x, cycle - begun));
  end

  // Memory may have performed the atomic. Its bytes are told to the model as
  // a write by another agent, once the late responses have been discarded.
  wait_cycles(200);
  for (int i = 0; i < 4; i++) host_write(x + addr_t'(i), mem_read(x + addr_t'(i)));

  // Quarantined: every access to the line fails and changes nothing
  load_agent = core_load(1, 0, x, MTYPE_SYSTEM, SCOPE_AGENT);
  core_wait(1, load_agent);
  load_system = core_load(1, 1, x, MTYPE_SYSTEM, SCOPE_SYSTEM);
  core_wait(1, load_system);
  store = core_store_word(2, 0, x + 8, 64'hA5A5_0001, 4, MTYPE_SYSTEM, SCOPE_AGENT, 2);
  core_wait(2, store);
  again = core_atomic(3, 0, x, AMO_ADD, 0, 64'h1, 0, MTYPE_SYSTEM, SCOPE_SYSTEM, 0);
  core_wait(3, again);
  if (!core_err(1, load_agent)) check_fail($sformatf("agent load of %010h after the timeout returned no error", x));
  if (!core_err(1, load_system)) check_fail($sformatf("system load of %010h after the timeout returned no error", x));
  if (!core_err(2, store)) check_fail($sformatf("store-release to %010h after the timeout returned no error", x + 8));
  if (!core_err(3, again)) check_fail($sformatf("atomic to %010h after the timeout returned no error", x));

  // Timeout record with the line's address, quarantine hits only otherwise
  hazard_take_records();
  timeout_seen = 1'b0;
  foreach (hazard_found[i]) begin
    record_t r;
    r = hazard_found[i];
    if ((int'(r.info[27:24]) == SOURCE_TIMEOUT) && (r.addr[39:7] == line[39:7]) &&
        (int'(r.info[19:16]) == slice) && r.info[30]) begin
      timeout_seen = 1'b1;
    end else if (!((int'(r.info[27:24]) == 11) && (r.addr[39:7] == line[39:7]))) begin
      check_fail($sformatf("record source %0d unit %0d address %010h info %08h after the atomic timeout on %010h",
                           r.info[27:24], r.info[19:16], r.addr, r.info, x));
    end
  end
  if (!timeout_seen) check_fail($sformatf("no timeout record of slice %0d with the address of %010h among %0d records",
                                          slice, line, hazard_found.size()));
  quarantine_find(line, 1'b0, index, whole);
  if (index < 0) begin
    check_fail($sformatf("no quarantine entry for %010h after its atomic timed out", line));
  end else begin
    apb_write(REG_QUAR_BASE + 16'(slice * 256) + 16'h04, 32'(1) << index);
    apb_read(REG_QUAR_BASE + 16'(slice * 256), valid);
    if (valid[index]) check_fail($sformatf("quarantine entry %0d of slice %0d still valid after its clear", index, slice));
  end
  if (whole) check_fail($sformatf("slice %0d quarantined whole", slice));

  // Cleared: the same accesses succeed
  fence_wait(1, 0, SCOPE_SYSTEM, 1);
  load_agent = core_load(1, 0, x, MTYPE_SYSTEM, SCOPE_AGENT);
  core_wait(1, load_agent);
  load_system = core_load(1, 1, x, MTYPE_SYSTEM, SCOPE_SYSTEM);
  core_wait(1, load_system);
  store = core_store_word(2, 0, x + 8, 64'hA5A5_0002, 4, MTYPE_SYSTEM, SCOPE_AGENT, 2);
  core_wait(2, store);
  again = core_atomic(3, 0, x, AMO_ADD, 0, 64'h1, 0, MTYPE_SYSTEM, SCOPE_SYSTEM, 0);
  core_wait(3, again);
  if (core_err(1, load_agent)) check_fail($sformatf("agent load of %010h failed after the quarantine clear", x));
  if (core_err(1, load_system)) check_fail($sformatf("system load of %010h failed after the quarantine clear", x));
  if (core_err(2, store)) check_fail($sformatf("store-release to %010h failed after the quarantine clear", x + 8));
  if (core_err(3, again)) check_fail($sformatf("atomic to %010h failed after the quarantine clear", x));
  apb_write(REG_MEM_TIMEOUT, MEM_TIMEOUT_RESET);
  hazard_take_records();
  foreach (hazard_found[i]) begin
    check_fail($sformatf("record source %0d address %010h after the quarantine clear",
                         hazard_found[i].info[27:24], hazard_found[i].addr));
  end
  quarantine_clear_all();
  hazard_end("atomic_timeout_quarantine");
endtask

// =============================================================================
// 4. Agent-scope atomic on a system-coherent page
// =============================================================================

// Performed in memory as one AXI5 atomic: memory holds the result when the
// atomic responds, and another cluster's system acquire and loads return it
task automatic hazard_agent_atomic_one(int variant, int op, int size, int sem, bit cached);
  /*verilator no_inline_task*/
  addr_t x;
  int bytes;
  int amo;
  int uid;
  logic [63:0] start;
  logic [63:0] operand;
  logic [63:0] compare;
  logic [63:0] old;
  logic [63:0] want;
  logic [63:0] value;
  logic [63:0] keep;
  logic [31:0] ignored;
  bytes = size ? 8 : 4;
  keep = size ? '1 : 64'h0000_0000_FFFF_FFFF;
  x = line_in_slice(HAZARD_SYSTEM_BASE + 40'h300_0000, variant % 4, variant) + addr_t'(8 * variant);
  if (cached) load_wait(2, 0, x, MTYPE_SYSTEM, ignored);
  start = memory_word(x, bytes);
  operand = {$urandom, $urandom} & keep;
  compare = (op == AMO_CAS) ? start : ~start & keep;
  hazard_watch_line(x);
  amo = core_atomic(0, 0, x, op, size, operand, compare, MTYPE_SYSTEM, SCOPE_AGENT, sem);
  core_wait(0, amo);
  hazard_watch = '1;
  if (core_err(0, amo)) begin
    check_fail($sformatf("agent atomic op %0d on system page %010h failed", op, x));
    return;
  end
  old = core_word(0, amo, x, bytes);
  want = amo_apply(op, size, old, operand, compare);
  if (old != start) begin
    check_fail($sformatf("agent atomic op %0d at %010h returned %016h, memory held %016h", op, x,
                         old, start));
  end
  if ((hazard_watch_atomics != 1) || (hazard_watch_reads != 0) || (hazard_watch_writes != 0)) begin
    check_fail($sformatf(
               "agent atomic op %0d at %010h: %0d AXI5 atomics, %0d reads and %0d writes to its line, one atomic expected",
               op, x, hazard_watch_atomics, hazard_watch_reads, hazard_watch_writes));
  end
  if (memory_word(x, bytes) != want) begin
    check_fail($sformatf("memory at %010h holds %016h when the atomic responds, the atomic gives %016h",
                         x, memory_word(x, bytes), want));
  end

  fence_wait(1, 0, SCOPE_SYSTEM, 1);
  uid = core_load(1, 0, x, MTYPE_SYSTEM, SCOPE_SYSTEM, 1);
  core_wait(1, uid);
  value = core_word(1, uid, x, bytes);
  if (core_err(1, uid) || (value != want)) begin
    check_fail($sformatf("system load-acquire of %010h read %016h (error %0b), the atomic gives %016h",
                         x, value, core_err(1, uid), want));
  end
  uid = core_load(3, 0, x, MTYPE_SYSTEM, SCOPE_AGENT);
  core_wait(3, uid);
  value = core_word(3, uid, x, bytes);
  if (core_err(3, uid) || (value != want)) begin
    check_fail($sformatf("agent load of %010h read %016h (error %0b), the atomic gives %016h", x,
                         value, core_err(3, uid), want));
  end
endtask

task automatic hazard_agent_atomic_system_page();
  /*verilator no_inline_task*/
  hazard_begin("agent_atomic_system_page");
  hazard_agent_atomic_one(0, AMO_ADD, 0, 0, 1'b0);
  hazard_agent_atomic_one(1, AMO_SWAP, 1, 0, 1'b1);
  hazard_agent_atomic_one(2, AMO_CAS, 0, 3, 1'b0);
  hazard_agent_atomic_one(3, AMO_UMAX, 1, 2, 1'b1);
  hazard_agent_atomic_one(4, AMO_XOR, 0, 1, 1'b1);
  hazard_agent_atomic_one(5, AMO_CAS, 1, 0, 1'b1);
  hazard_end("agent_atomic_system_page");
endtask


// =============================================================================
// 5. Counters on lines of one slice, one line held
// =============================================================================

// Every cluster adds one to a counter on each of four lines of slice 2, for
// a number of rounds. On agent-coherent pages the fill of line 0 is held; on
// system-coherent pages, where every atomic goes to memory, the write
// response of the first atomic to line 0 is. The atomics to the other lines
// must all respond before that hold ends, and every counter ends exact.
task automatic hazard_counters_one(int mtype, int rounds);
  /*verilator no_inline_task*/
  addr_t counters[COUNTER_LINES];
  logic [31:0] start[COUNTER_LINES];
  int uids[CLUSTERS][$];
  int line_of[CLUSTERS][$];
  longint done_at[CLUSTERS][$];
  bit seen[int];
  longint held_from;
  longint first_held;
  longint last_other;
  int late;
  int total;
  int pending;
  for (int k = 0; k < COUNTER_LINES; k++) begin
    counters[k] = line_in_slice(hazard_base(mtype) + 40'h400_0000, 2, 3 * k) + addr_t'(12 * k);
  end

  if (mtype == MTYPE_AGENT) begin
    for (int k = 1; k < COUNTER_LINES; k++) begin
      logic [31:0] value;
      load_wait(0, 0, counters[k], mtype, value);
    end
  end
  for (int k = 0; k < COUNTER_LINES; k++) start[k] = memory_word(counters[k], 4);
  mem_stall(counters[0], mtype != MTYPE_AGENT, 1, COUNTER_HOLD);
  hazard_watch_line(counters[0]);

  for (int r = 0; r < rounds; r++) begin
    for (int k = 0; k < COUNTER_LINES; k++) begin
      for (int c = 0; c < CLUSTERS; c++) begin
        uids[c].push_back(core_atomic(c, (r * COUNTER_LINES + k) % WAVES, counters[k], AMO_ADD, 0,
                                      64'h1, 0, mtype, SCOPE_AGENT, 0));
        line_of[c].push_back(k);
        done_at[c].push_back(-1);
      end
    end
  end
  total = CLUSTERS * rounds;

  pending = CLUSTERS * rounds * COUNTER_LINES;
  while (pending > 0) begin
    @(posedge clk);
    for (int c = 0; c < CLUSTERS; c++) begin
      foreach (uids[c][i]) begin
        if ((done_at[c][i] < 0) && core_done(c, uids[c][i])) begin
          done_at[c][i] = cycle;
          pending--;
        end
      end
    end
  end
  held_from = (mtype == MTYPE_AGENT) ? hazard_watch_first_read : hazard_watch_first_atomic;
  hazard_watch = '1;

  last_other = -1;
  first_held = -1;
  late = 0;
  for (int c = 0; c < CLUSTERS; c++) begin
    foreach (uids[c][i]) begin
      int k;
      int old;
      k = line_of[c][i];
      if ((k != 0) && (done_at[c][i] > last_other)) last_other = done_at[c][i];
      if ((k == 0) && ((first_held < 0) || (done_at[c][i] < first_held))) first_held = done_at[c][i];
      if ((k != 0) && (held_from >= 0) && (done_at[c][i] >= held_from + COUNTER_HOLD)) late++;
      if (core_err(c, uids[c][i])) begin
        check_fail($sformatf("counter atomic at %010h failed", counters[k]));
        continue;
      end
      old = int'(32'(core_word(c, uids[c][i], counters[k], 4)) - start[k]);
      if ((old < 0) || (old >= total) || seen.exists(k * total + old)) begin
        check_fail($sformatf("counter at %010h: reply %0d repeated or out of range", counters[k],
                             old));
      end
      seen[k*total+old] = 1'b1;
    end
  end

  if (held_from < 0) begin
    check_fail($sformatf("mtype %0d: no %s to the held line %010h was seen", mtype,
                         (mtype == MTYPE_AGENT) ? "read" : "AXI5 atomic", counters[0]));
  end else if (last_other >= held_from + COUNTER_HOLD) begin
    check_fail($sformatf(
               "mtype %0d: %0d atomics to other lines of the slice responded after the hold of %010h ended (%0d plus %0d), the last at %0d",
               mtype, late, counters[0], held_from, COUNTER_HOLD, last_other));
  end
  $display("[%0d] counters mtype %0d: hold from %0d, first atomic to the held line at %0d, last to another line at %0d",
           cycle, mtype, held_from, first_held, last_other);

  for (int k = 0; k < COUNTER_LINES; k++) begin
    int uid;
    uid = core_atomic(1, 0, counters[k], AMO_ADD, 0, 0, 0, mtype, SCOPE_AGENT, 0);
    core_wait(1, uid);
    if (32'(core_word(1, uid, counters[k], 4)) != start[k] + 32'(total)) begin
      check_fail($sformatf("counter at %010h ends at %08h, expected %08h", counters[k],
                           32'(core_word(1, uid, counters[k], 4)), start[k] + 32'(total)));
    end
  end
  if ((mtype == MTYPE_SYSTEM) && (memory_word(counters[0], 4) != 64'(start[0] + 32'(total)))) begin
    check_fail($sformatf("memory at %010h holds %08h, the counter ends at %08h", counters[0],
                         memory_word(counters[0], 4), start[0] + 32'(total)));
  end
endtask

task automatic hazard_counters();
  /*verilator no_inline_task*/
  hazard_begin("atomic_counters_one_slice");
  hazard_counters_one(MTYPE_AGENT, 4);
  hazard_counters_one(MTYPE_SYSTEM, 2);
  hazard_end("atomic_counters_one_slice");
endtask


// =============================================================================
// 6. Whole-sector store waiting on a fill with RPOISON in that sector
// =============================================================================

// The fill is started by cluster 0's load of the line's other chunk
// (MISS_OTHER), of the sector's own chunk (MISS_SAME, which may fail and is
// allowed to by the model), or by the store's own miss. The store is a
// store-release or a plain store followed by a release fence.
localparam int MISS_NONE = 0;
localparam int MISS_OTHER = 1;
localparam int MISS_SAME = 2;

task automatic hazard_poison_sector_one(int k, int sector, int miss_kind, bit release_store,
                                        bit whole_chunk);
  /*verilator no_inline_task*/
  addr_t x;
  addr_t sector_addr;
  addr_t chunk_addr;
  addr_t other_chunk;
  int miss;
  int store;
  int uid;
  int granule;
  mask_t mask;
  chunk_t data;
  chunk_t seen_data;
  bit done;
  bit failed;
  x = line_in_slice(HAZARD_AGENT_BASE + 40'h500_0000, k % 4, k);
  sector_addr = x + addr_t'(32 * sector);
  chunk_addr = (sector_addr >> 6) << 6;
  other_chunk = x + addr_t'(64 * (1 - sector / 2));
  granule = $urandom_range(3);
  mem_poison(sector_addr + addr_t'(8 * granule));
  mem_stall(x, 1'b0, 1, HAZARD_FILL_HOLD);
  data = random_chunk();
  mask = whole_chunk ? '1 : (mask_t'({32{1'b1}}) << (32 * (sector % 2)));

  miss = -1;
  if (miss_kind == MISS_SAME) model.taint_line(x);
  if (miss_kind != MISS_NONE) begin
    miss = core_load(0, 0, (miss_kind == MISS_SAME) ? chunk_addr : other_chunk, MTYPE_AGENT);
    wait_cycles(20);
  end
  if (release_store) begin
    store = core_store(1, 0, chunk_addr, mask, data, MTYPE_AGENT, SCOPE_AGENT, 2);
    core_wait(1, store);
    if (core_err(1, store)) check_fail($sformatf("store-release to %010h failed", chunk_addr));
  end else begin
    void'(core_store(1, 0, chunk_addr, mask, data, MTYPE_AGENT));
    fence_wait(1, 0, SCOPE_AGENT, 2);
  end
  if (miss >= 0) begin
    core_wait(0, miss);
    if ((miss_kind == MISS_OTHER) && core_err(0, miss)) begin
      check_fail($sformatf("load of the clean chunk %010h failed", other_chunk));
    end
  end

  fence_wait(2, 0, SCOPE_AGENT, 1);
  uid = core_load(2, 0, chunk_addr, MTYPE_AGENT);
  core_wait(2, uid);
  seen_data = core_chunk(2, uid);
  if (core_err(2, uid)) begin
    check_fail($sformatf("sector %0d of %010h (RPOISON granule %0d) read with an error after a whole-sector store",
                         sector, x, granule));
  end else begin
    for (int i = 0; i < 64; i++) begin
      if (mask[i] && (seen_data[8*i+:8] != data[8*i+:8])) begin
        check_fail($sformatf("byte %010h reads %02h after the whole-sector store of %02h",
                             chunk_addr + addr_t'(i), seen_data[8*i+:8], data[8*i+:8]));
        break;
      end
    end
  end

  // The write-back carries the stored bytes with no poison on them
  maint_range(1, x, x + 128, done, failed);
  if (done) begin
    if (failed) check_fail($sformatf("flush of %010h reported a failed write", x));
    for (int g = 0; g < 8; g++) begin
      if (mask[8*g] && mem_poisoned(chunk_addr + addr_t'(8 * g))) begin
        check_fail($sformatf("granule %010h written back with poison after a whole-sector store",
                             chunk_addr + addr_t'(8 * g)));
      end
    end
    for (int i = 0; i < 64; i++) begin
      if (mask[i] && (mem_read(chunk_addr + addr_t'(i)) != data[8*i+:8])) begin
        check_fail($sformatf("memory byte %010h holds %02h after the flush, stored %02h",
                             chunk_addr + addr_t'(i), mem_read(chunk_addr + addr_t'(i)),
                             data[8*i+:8]));
        break;
      end
    end
  end
endtask

// Loads of both chunks of a line with one RPOISON sector, merged into one L1
// fill: only the poisoned chunk fails, and the clean chunk is served again
// once the line is fetched anew
task automatic hazard_poison_chunk_loads(int k, int sector);
  /*verilator no_inline_task*/
  addr_t x;
  addr_t poisoned;
  addr_t clean;
  int first;
  int second;
  int again;
  x = line_in_slice(HAZARD_AGENT_BASE + 40'h580_0000, k % 4, k);
  poisoned = x + addr_t'(64 * (sector / 2));
  clean = x + addr_t'(64 * (1 - sector / 2));
  model.taint_line(x);
  mem_poison(x + addr_t'(32 * sector + 8 * $urandom_range(3)));
  first = core_load(3, 0, clean, MTYPE_AGENT);
  second = core_load(3, 1, poisoned, MTYPE_AGENT);
  core_wait(3, first);
  core_wait(3, second);
  if (core_err(3, first)) begin
    check_fail($sformatf("load of the clean chunk %010h failed beside RPOISON sector %0d", clean,
                         sector));
  end
  if (!core_err(3, second)) begin
    check_fail($sformatf("load of %010h with RPOISON sector %0d returned no error", poisoned,
                         sector));
  end
  again = core_load(3, 2, clean, MTYPE_AGENT);
  core_wait(3, again);
  if (core_err(3, again)) begin
    check_fail($sformatf("second load of the clean chunk %010h failed", clean));
  end
endtask

task automatic hazard_poison_sector();
  /*verilator no_inline_task*/
  hazard_begin("poison_sector_store");
  hazard_poison_sector_one(0, 0, MISS_OTHER, 1'b1, 1'b0);
  hazard_poison_sector_one(1, 3, MISS_OTHER, 1'b0, 1'b0);
  hazard_poison_sector_one(2, 1, MISS_SAME, 1'b1, 1'b0);
  hazard_poison_sector_one(3, 2, MISS_SAME, 1'b0, 1'b0);
  hazard_poison_sector_one(4, 1, MISS_NONE, 1'b1, 1'b0);
  hazard_poison_sector_one(5, 2, MISS_NONE, 1'b0, 1'b0);
  hazard_poison_sector_one(6, 1, MISS_OTHER, 1'b1, 1'b1);
  hazard_poison_chunk_loads(7, 1);
  hazard_poison_chunk_loads(8, 2);
  hazard_take_records();
  hazard_end("poison_sector_store");
endtask

// =============================================================================
// 7. Fence after an L1 tag parity error
// =============================================================================

// The line is installed in cluster 5's L1 and one bit of its tag entry is
// flipped: the parity bit, or a tag bit. A fence whose ignored address names
// another line of the same L1 set follows, then a refetch. Every record is an
// L1 tag record of cluster 5 with the line's set, and with its whole address
// when the tag itself is intact.
task automatic hazard_fence_parity_one(int k, int scope, int sem, bit tag_bit, bit default_fence);
  /*verilator no_inline_task*/
  addr_t x;
  addr_t other;
  int c;
  int way;
  int uid;
  int logged;
  bit kept;
  logic [31:0] value;
  c = 5;
  kept = (scope == SCOPE_WG) || (sem == 2);
  logged = 0;
  x = HAZARD_AGENT_BASE + 40'h600_0000 + (addr_t'(k) << 14) +
      (default_fence ? 40'h0 : (addr_t'(1 + k % 31) << 7));
  other = x ^ 40'h50_0000;
  hazard_take_records();
  load_wait(c, 0, x, MTYPE_AGENT, value, SCOPE_WG);
  wait_cycles(L1_INSTALL_WAIT);
  way = l1_find_way(c, x);
  if (way < 0) begin
    check_fail($sformatf("line %010h not found in the L1 of cluster %0d", x, c));
    return;
  end
  l1_tag_flip(c, way, int'(x[11:7]), tag_bit ? $urandom_range(L1_TAG_W - 2) : L1_TAG_W - 1);
  if (default_fence) uid = core_fence(c, 1, scope, sem);
  else uid = core_fence_at(c, 1, scope, sem, other);
  core_wait(c, uid);
  wait_cycles(20);
  hazard_take_records();
  foreach (hazard_found[i]) begin
    record_t r;
    bit good;
    r = hazard_found[i];
    good = (int'(r.info[27:24]) == SOURCE_L1_TAG) && (int'(r.info[19:16]) == 8 + c) &&
        !r.info[30] && (r.addr[11:7] == x[11:7]) && (r.addr[39:7] != other[39:7]) &&
        (tag_bit || (r.addr[39:7] == x[39:7]));
    if (good) logged++;
    if (!good) begin
      check_fail($sformatf(
                 "fence scope %0d sem %0d after a %s flip on %010h (fence address %010h): record source %0d unit %0d address %010h info %08h",
                 scope, sem, tag_bit ? "tag" : "parity", x, default_fence ? 40'h0 : other,
                 r.info[27:24], r.info[19:16], r.addr, r.info));
    end
  end

  // Refetched from the L2 without an error; the model checks the data
  uid = core_load(c, 0, x, MTYPE_AGENT, SCOPE_WG);
  core_wait(c, uid);
  if (core_err(c, uid)) check_fail($sformatf("load of %010h after an L1 tag flip failed", x));
  wait_cycles(20);
  hazard_take_records();
  foreach (hazard_found[i]) begin
    record_t r;
    r = hazard_found[i];
    if (!((int'(r.info[27:24]) == SOURCE_L1_TAG) && (int'(r.info[19:16]) == 8 + c) &&
          (r.addr[11:7] == x[11:7]) && (tag_bit || (r.addr[39:7] == x[39:7])))) begin
      check_fail($sformatf("load of %010h after a %s flip: record source %0d unit %0d address %010h",
                           x, tag_bit ? "tag" : "parity", r.info[27:24], r.info[19:16], r.addr));
    end else begin
      logged++;
    end
  end

  // A line the fence leaves valid is found bad by the load at the latest
  if (kept && (logged == 0)) begin
    check_fail($sformatf("no L1 tag record for the %s flip on %010h after fence scope %0d sem %0d and a load",
                         tag_bit ? "tag" : "parity", x, scope, sem));
  end
endtask

task automatic hazard_fence_parity();
  /*verilator no_inline_task*/
  int k;
  hazard_begin("fence_after_l1_tag_parity");
  k = 0;
  for (int flip = 0; flip < 2; flip++) begin
    hazard_fence_parity_one(k++, SCOPE_WG, 3, flip != 0, 1'b0);
    hazard_fence_parity_one(k++, SCOPE_AGENT, 2, flip != 0, 1'b0);
    hazard_fence_parity_one(k++, SCOPE_AGENT, 1, flip != 0, 1'b0);
    hazard_fence_parity_one(k++, SCOPE_SYSTEM, 3, flip != 0, 1'b0);
    hazard_fence_parity_one(k++, SCOPE_AGENT, 2, flip != 0, 1'b1);
  end
  hazard_end("fence_after_l1_tag_parity");
endtask

// =============================================================================
// Hazard run
// =============================================================================

task automatic hazard_run();
  /*verilator no_inline_task*/
  hazard_failed_cases = 0;
  hazard_summary.delete();
  model.hold_errors = 1'b1;
  hazard_cases_run = 0;
  void'($value$plusargs("hazard_only=%s", hazard_only));
  mem_latency(HAZARD_READ_LATENCY, HAZARD_WRITE_LATENCY, 4);
  if (hazard_selected("atomic_mid_fill")) hazard_mid_fill();
  if (hazard_selected("system_barrier_progress")) hazard_barrier_progress();
  if (hazard_selected("atomic_timeout_quarantine")) hazard_atomic_timeout();
  if (hazard_selected("agent_atomic_system_page")) hazard_agent_atomic_system_page();
  if (hazard_selected("atomic_counters_one_slice")) hazard_counters();
  if (hazard_selected("poison_sector_store")) hazard_poison_sector();
  if (hazard_selected("fence_after_l1_tag_parity")) hazard_fence_parity();
  if (hazard_cases_run == 0) check_fail($sformatf("no hazard case is named %s", hazard_only));
  mem_latency(192, 96, 8);
  model.hold_errors = 1'b0;
  foreach (hazard_summary[i]) $display("%s", hazard_summary[i]);
  $display("hazard cases failed: %0d of %0d", hazard_failed_cases, hazard_cases_run);
endtask
