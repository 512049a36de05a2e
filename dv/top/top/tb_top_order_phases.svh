// =============================================================================
// tb_top_order_phases.svh
// Request order on a line held by a memory atomic
// =============================================================================

// =============================================================================
// Constants and state
// =============================================================================

localparam addr_t PARK_DRAIN_BASE = 40'h02_4000_0000;
localparam addr_t PARK_BURST_BASE = 40'h02_4800_0000;
localparam int PARK_CLUSTER = 2;
localparam int PARK_LATENCY = 40;
localparam int PARK_REQUESTS = 26;
localparam int PARK_DRAIN_VARIANTS = 8;
localparam int PARK_BURSTS = 12;
localparam logic [31:0] PARK_SEED = 32'h5A17_0001;
localparam logic [31:0] PARK_WCB_IDLE_RESET = 32'd64;

// Every request of a burst must be answered this many cycles after the
// burst's first request. A burst that performs every atomic in memory one
// after the other needs well under a thousand.
localparam int PARK_BOUND = 4000;

// Store masks of the two wavefronts that write one chunk in the drain case
localparam mask_t PARK_FIRST_MASK = 64'h1b7c_8b0c_8a57_ec68;
localparam mask_t PARK_SECOND_MASK = 64'h666e_80d3_aa2a_5be1;

typedef struct {
  int          op;
  int          sem;
  int          wave;
  addr_t       addr;
  mask_t       mask;
  chunk_t      wdata;
  int          amo_op;
  int          amo_size;
  logic [63:0] amo_cmp;
  longint      accepted;
  bit          answered;
  bit          err;
  chunk_t      data;
} park_entry_t;

park_entry_t park_log       [$];
int          park_tag_entry [512];
bit          park_logging;
logic [32:0] park_line_tag;
int          park_uids      [$];
longint      park_start;
logic [31:0] park_rng;
int          park_failed;
string       park_prefix;

// =============================================================================
// Acceptance log of the watched line
// =============================================================================

// Taken at the port, so the log holds the order in which the cluster accepted
// its requests, whatever order the driver picked them in
always @(posedge clk) begin
  if (rst_n && park_logging) begin
    int c;
    int tag;
    int index;
    c = PARK_CLUSTER;
    if (s_core_valid[c] && s_core_ready[c] && (s_core_op[2*c+:2] != 2'(OP_FENCE)) &&
        (s_core_addr[40*c+7+:33] == park_line_tag)) begin
      park_entry_t e;
      e.op       = int'(s_core_op[2*c+:2]);
      e.sem      = int'(s_core_sem[2*c+:2]);
      e.wave     = int'(s_core_wave[6*c+:6]);
      e.addr     = s_core_addr[40*c+:40];
      e.mask     = s_core_mask[64*c+:64];
      e.wdata    = s_core_wdata[512*c+:512];
      e.amo_op   = int'(s_core_amo_op[4*c+:4]);
      e.amo_size = int'(s_core_amo_size[c]);
      e.amo_cmp  = s_core_amo_cmp[64*c+:64];
      e.accepted = cycle;
      e.answered = 1'b0;
      e.err      = 1'b0;
      e.data     = '0;
      park_log.push_back(e);
      if (has_response(e.op, e.sem)) park_tag_entry[int'(s_core_tag[9*c+:9])] = park_log.size() - 1;
    end
    if (s_core_rsp_valid[c] && s_core_rsp_ready[c]) begin
      tag   = int'(s_core_rsp_tag[9*c+:9]);
      index = park_tag_entry[tag];
      if (index >= 0) begin
        park_log[index].answered = 1'b1;
        park_log[index].err      = s_core_rsp_err[c];
        park_log[index].data     = s_core_rsp_data[512*c+:512];
        park_tag_entry[tag]      = -1;
      end
    end
  end
end

// =============================================================================
// Stimulus
// =============================================================================

// Bursts come from a generator of their own, so each burst is the same on
// every run seed
function automatic logic [31:0] park_word();
  /*verilator no_inline_task*/
  park_rng ^= park_rng << 13;
  park_rng ^= park_rng >> 17;
  park_rng ^= park_rng << 5;
  return park_rng;
endfunction

function automatic int park_pick(int range);
  /*verilator no_inline_task*/
  return int'(park_word() % 32'(range));
endfunction

function automatic chunk_t park_chunk();
  /*verilator no_inline_task*/
  chunk_t data;
  for (int i = 0; i < 16; i++) data[32*i+:32] = park_word();
  return data;
endfunction

function automatic mask_t park_mask();
  /*verilator no_inline_task*/
  case (park_pick(4))
    0: return '1;
    1: return mask_t'(64'hFF) << (8 * park_pick(8));
    2: return {park_word(), park_word()} & {park_word(), park_word()};
    default: return {park_word(), park_word()};
  endcase
endfunction

// Load kinds: 0 plain, 1 agent load-acquire, 2 system scope
function automatic void park_load(addr_t line, int wave, int chunk, int kind);
  /*verilator no_inline_task*/
  addr_t a;
  a = line + addr_t'(64 * chunk);
  case (kind)
    1: park_uids.push_back(core_load(PARK_CLUSTER, wave, a, MTYPE_SYSTEM, SCOPE_AGENT, 1));
    2: park_uids.push_back(core_load(PARK_CLUSTER, wave, a, MTYPE_SYSTEM, SCOPE_SYSTEM, 0));
    default: park_uids.push_back(core_load(PARK_CLUSTER, wave, a, MTYPE_SYSTEM, SCOPE_AGENT, 0));
  endcase
endfunction

function automatic void park_store(addr_t line, int wave, int chunk, mask_t mask, bit store_release);
  /*verilator no_inline_task*/
  park_uids.push_back(core_store(PARK_CLUSTER, wave, line + addr_t'(64 * chunk), mask,
                                 park_chunk(), MTYPE_SYSTEM, store_release ? SCOPE_AGENT : SCOPE_WG,
                                 store_release ? 2 : 0));
endfunction

function automatic void park_atomic(addr_t addr, int wave, int op, int size, bit acquire);
  /*verilator no_inline_task*/
  logic [63:0] operand;
  logic [63:0] compare;
  operand = {park_word(), park_word()};
  compare = {park_word(), park_word()};
  if (size == 0) begin
    operand[63:32] = '0;
    compare[63:32] = '0;
  end
  park_uids.push_back(core_atomic(PARK_CLUSTER, wave, addr, op, size, operand, compare,
                                  MTYPE_SYSTEM, SCOPE_AGENT, acquire ? 1 : 0));
endfunction

function automatic int park_amo_op();
  /*verilator no_inline_task*/
  int ops[8];
  ops = '{AMO_ADD, AMO_XOR, AMO_OR, AMO_AND, AMO_SWAP, AMO_UMAX, AMO_SMIN, AMO_CAS};
  return ops[park_pick(8)];
endfunction

// =============================================================================
// Burst frame
// =============================================================================

task automatic park_begin(addr_t line, logic [31:0] seed, output chunk_t start_chunks[2]);
  /*verilator no_inline_task*/
  wait_all_idle();
  mem_latency(PARK_LATENCY, PARK_LATENCY, 0);
  model.held_errors.delete();
  park_rng = (seed == 0) ? 32'h1 : seed;
  park_uids.delete();
  park_log.delete();
  foreach (park_tag_entry[t]) park_tag_entry[t] = -1;
  park_line_tag = line[39:7];
  start_chunks[0] = mem_chunk(line);
  start_chunks[1] = mem_chunk(line + 64);
  park_logging = 1'b1;
  park_start = cycle;
endtask

function automatic void park_check_fail(string check, string text);
  /*verilator no_inline_task*/
  check_fail($sformatf("%s.%s: %s", park_prefix, check, text));
endfunction

function automatic void park_model_errors(string label);
  /*verilator no_inline_task*/
  if (model.held_errors.size() != 0) begin
    park_check_fail("model", $sformatf("%s: %0d mismatches, first %s", label,
                                       model.held_errors.size(), model.held_errors[0]));
  end
  model.held_errors.delete();
endfunction

// The line's bytes with every store and atomic applied in acceptance order.
// With one cluster and no other writer that is the line's coherence order,
// so each atomic must return the bytes before it and memory must end with
// the bytes after the last write.
task automatic park_check_order(string label, addr_t line, chunk_t start_chunks[2]);
  /*verilator no_inline_task*/
  logic [7:0] bytes[128];
  int writer[128];
  int wrong;
  int first;
  for (int i = 0; i < 128; i++) begin
    bytes[i]  = start_chunks[i/64][8*(i%64)+:8];
    writer[i] = -1;
  end

  foreach (park_log[k]) begin
    park_entry_t e;
    e = park_log[k];
    if (e.err) begin
      park_check_fail("error", $sformatf("%s: op %0d of wave %0d at %010h answered with an error",
                                         label, e.op, e.wave, e.addr));
      continue;
    end
    if (e.op == OP_STORE) begin
      for (int i = 0; i < 64; i++) begin
        if (e.mask[i]) begin
          bytes[64*int'(e.addr[6])+i]  = e.wdata[8*i+:8];
          writer[64*int'(e.addr[6])+i] = k;
        end
      end
    end else if (e.op == OP_ATOMIC) begin
      logic [63:0] old;
      logic [63:0] seen;
      logic [63:0] operand;
      logic [63:0] result;
      int count;
      int lane;
      int offset;
      count  = e.amo_size ? 8 : 4;
      lane   = int'(e.addr[5:0]);
      offset = int'(e.addr[6:0]);
      old = '0;
      seen = '0;
      operand = '0;
      for (int i = 0; i < count; i++) begin
        old[8*i+:8]     = bytes[offset+i];
        seen[8*i+:8]    = e.data[8*(lane+i)+:8];
        operand[8*i+:8] = e.wdata[8*(lane+i)+:8];
      end
      if (seen != old) begin
        park_check_fail("atomic", $sformatf(
                        "%s: atomic op %0d of wave %0d at %010h returned %016h, the writes accepted before it leave %016h",
                        label, e.amo_op, e.wave, e.addr, seen, old));
      end
      result = amo_apply(e.amo_op, e.amo_size, old, operand, e.amo_cmp);
      for (int i = 0; i < count; i++) begin
        bytes[offset+i]  = result[8*i+:8];
        writer[offset+i] = k;
      end
    end
  end

  wrong = 0;
  first = -1;
  for (int i = 0; i < 128; i++) begin
    if (mem_read(line + addr_t'(i)) != bytes[i]) begin
      wrong++;
      if (first < 0) first = i;
    end
  end
  if (wrong != 0) begin
    park_check_fail("memory", $sformatf(
                    "%s: %0d bytes of %010h differ from the accepted order, first %010h holds %02h, the last write to it (request %0d of wave %0d, accepted at %0d) gives %02h",
                    label, wrong, line, line + addr_t'(first), mem_read(line + addr_t'(first)),
                    writer[first], (writer[first] >= 0) ? park_log[writer[first]].wave : -1,
                    (writer[first] >= 0) ? park_log[writer[first]].accepted : -1, bytes[first]));
  end
endtask

// Waits for every request up to the bound. A burst left open is reported
// and cleared by a reset, so the next burst starts clean.
task automatic park_end(string label, addr_t line, chunk_t start_chunks[2]);
  /*verilator no_inline_task*/
  int open;
  int uid;
  longint last;
  longint answered;
  open = 0;
  while (1) begin
    open = 0;
    foreach (park_uids[i]) if (!core_done(PARK_CLUSTER, park_uids[i])) open++;
    if ((open == 0) || (cycle - park_start >= PARK_BOUND)) break;
    @(posedge clk);
  end
  answered = cycle - park_start;
  last = 0;
  foreach (park_log[k]) begin
    if (park_log[k].accepted - park_start > last) last = park_log[k].accepted - park_start;
  end

  if (open != 0) begin
    park_logging = 1'b0;
    park_failed++;
    $display("[%0d] %s %s: %0d of %0d requests open %0d cycles after the first, %0d accepted",
             cycle, park_prefix, label, open, park_uids.size(), cycle - park_start,
             park_log.size());
    foreach (model.open[u]) begin
      $display("OPEN slice %0d %s", slice_of(model.open[u].addr), model.describe(model.open[u]));
    end
    park_check_fail("unanswered", $sformatf(
                    "%s: %0d of %0d requests to %010h not answered within %0d cycles; order and memory not checked",
                    label, open, park_uids.size(), line, PARK_BOUND));
    park_model_errors(label);
    reset_block(20, 1'b0);
    return;
  end

  // A system release puts every write of the cluster in memory
  uid = core_fence(PARK_CLUSTER, 0, SCOPE_SYSTEM, 2);
  core_wait(PARK_CLUSTER, uid);
  park_logging = 1'b0;
  wait_cycles(4);
  begin
    int mark;
    mark = check_errors.size();
    park_check_order(label, line, start_chunks);
    park_model_errors(label);
    if (check_errors.size() != mark) park_failed++;
    $display("[%0d] %s %s: %0d requests accepted in %0d cycles, all answered within %0d cycles, %s",
             cycle, park_prefix, label, park_log.size(), last + 1, answered,
             (check_errors.size() == mark) ? "order kept" : "order FAILED");
  end
endtask

// =============================================================================
// Drain case
// =============================================================================

// A load allocates the fill and three load-acquires and a store join it. A
// plain atomic then parks on the fill and eleven requests park behind it.
// Among them is a store of wave 0 to chunk 0, which the load-acquire behind
// it sends to the slice at once, and three requests later a store of wave 6
// to the same chunk. Only plain stores follow, which merge into the second
// store's write-combining entry, so that entry waits for its idle time. The
// idle time steps through the variants, so the second store reaches the
// slice at points across the replay of the park list.
task automatic park_drain_one(int variant);
  /*verilator no_inline_task*/
  addr_t x;
  chunk_t start_chunks[2];
  string label;
  int idle;
  x = line_in_slice(PARK_DRAIN_BASE, variant % 4, variant);
  idle = 24 + 10 * variant;
  label = $sformatf("variant %0d (line %010h, WCB_IDLE %0d)", variant, x, idle);
  phase = $sformatf("park drain %0d", variant);
  apb_write(REG_WCB_IDLE, 32'(idle));
  park_begin(x, PARK_SEED + 32'(variant), start_chunks);

  // Fill and the requests that join it
  park_load(x, 0, 0, 0);
  park_load(x, 1, 1, 1);
  park_load(x, 2, 0, 1);
  park_store(x, 3, 1, park_mask(), 1'b0);
  park_load(x, 4, 0, 1);
  wait_cycles(6);

  // Atomic decided for memory while the line is pending
  park_atomic(x + 40'h78, 5, AMO_ADD, 0, 1'b0);

  // Eleven behind it
  park_load(x, 6, 1, 0);
  park_store(x, 7, 1, park_mask(), 1'b0);
  park_load(x, 7, 0, 1);
  park_atomic(x + 40'h20, 3, AMO_OR, 1, 1'b0);
  park_store(x, 0, 0, PARK_FIRST_MASK, 1'b0);
  park_load(x, 3, 1, 1);
  park_atomic(x + 40'h10, 6, AMO_XOR, 1, 1'b0);
  park_store(x, 6, 0, PARK_SECOND_MASK, 1'b0);
  park_store(x, 5, 0, park_mask(), 1'b0);
  park_store(x, 0, 1, park_mask(), 1'b0);
  park_store(x, 3, 0, park_mask(), 1'b0);
  park_end(label, x, start_chunks);
endtask

task automatic park_drain_run();
  /*verilator no_inline_task*/
  int variants;
  park_prefix = "park_drain";
  park_failed = 0;
  model.hold_errors = 1'b1;
  if (!$value$plusargs("park_variants=%d", variants)) variants = PARK_DRAIN_VARIANTS;
  for (int v = 0; v < variants; v++) park_drain_one(v);
  apb_write(REG_WCB_IDLE, PARK_WCB_IDLE_RESET);
  model.hold_errors = 1'b0;
  mem_latency(192, 96, 8);
  $display("park drain variants failed: %0d of %0d", park_failed, variants);
endtask

// =============================================================================
// Random bursts
// =============================================================================

// 26 requests of one cluster to one system-coherent line, one a cycle: about
// 45% loads, 30% stores and 25% atomics, a fifth of the atomics with acquire,
// waves 0 to 7. The first load allocates the fill and the fourth request is a
// plain atomic, so that the atomic parks on the fill.
task automatic park_burst_one(int k, logic [31:0] seed);
  /*verilator no_inline_task*/
  addr_t x;
  chunk_t start_chunks[2];
  string label;
  x = line_in_slice(PARK_BURST_BASE, k % 4, k);
  label = $sformatf("burst %0d (seed %08h, line %010h)", k, seed, x);
  phase = $sformatf("park burst %0d", k);
  park_begin(x, seed, start_chunks);
  for (int i = 0; i < PARK_REQUESTS; i++) begin
    int wave;
    int chunk;
    int kind;
    wave  = park_pick(8);
    chunk = park_pick(2);
    kind  = park_pick(100);
    if (i == 0) begin
      park_load(x, 0, 0, 0);
    end else if (i == 3) begin
      park_atomic(x + 40'h78, wave, park_amo_op(), 0, 1'b0);
    end else if (kind < 45) begin
      case (park_pick(5))
        3: park_load(x, wave, chunk, 1);
        4: park_load(x, wave, chunk, 2);
        default: park_load(x, wave, chunk, 0);
      endcase
    end else if (kind < 75) begin
      park_store(x, wave, chunk, park_mask(), park_pick(4) == 0);
    end else begin
      int size;
      int offset;
      size   = park_pick(2);
      offset = size ? 8 * park_pick(8) : 4 * park_pick(16);
      park_atomic(x + addr_t'(64 * chunk + offset), wave, park_amo_op(), size, park_pick(5) == 0);
    end
    wait_cycles(1);
  end
  park_end(label, x, start_chunks);
endtask

task automatic park_burst_run();
  /*verilator no_inline_task*/
  int bursts;
  park_prefix = "park_burst";
  park_failed = 0;
  model.hold_errors = 1'b1;
  if (!$value$plusargs("park_bursts=%d", bursts)) bursts = PARK_BURSTS;
  for (int k = 0; k < bursts; k++) park_burst_one(k, PARK_SEED ^ (32'h9E37_79B9 * 32'(k + 1)));
  model.hold_errors = 1'b0;
  mem_latency(192, 96, 8);
  $display("park bursts failed: %0d of %0d", park_failed, bursts);
endtask
