// =============================================================================
// tb_top_mtype_phases.svh
// Accesses of two memory types to one line
// =============================================================================

// =============================================================================
// Constants
// =============================================================================

localparam int MTYPE_SURFACE = 1;
localparam int MTYPE_PITCH = 4;
localparam int MTYPE_HEIGHT = 2;
localparam int MTYPE_CLUSTER = 2;
localparam int MTYPE_RANDOM_CLUSTER = 5;
localparam addr_t MTYPE_PLAIN_BASE = 40'h00_9000_0000;
localparam addr_t MTYPE_RANDOM_PLAIN = 40'h00_9000_1000;
localparam mask_t MTYPE_PARTIAL_MASK = 64'h0b0d_1e60_0b27_d1f0;
localparam int MTYPE_RANDOM_OPS = 300;
localparam int MTYPE_RANDOM_BATCH = 24;
localparam int MTYPE_RANDOM_WAVES = 6;
localparam int MTYPE_RANDOM_PLAIN_LINES = 2;

// Blocks of the surface
localparam int MTYPE_BLOCK_SYSTEM_STORE = 0;
localparam int MTYPE_BLOCK_AGENT_STORE = 1;
localparam int MTYPE_BLOCK_SYSTEM_LOAD = 2;
localparam int MTYPE_BLOCK_AGENT_LOAD = 3;
localparam int MTYPE_BLOCK_RANDOM = 4;
localparam int MTYPE_RANDOM_BLOCKS = 2;

typedef struct {
  longint cycle;
  int     op;
  int     wave;
  int     mtype;
  addr_t  addr;
} mtype_accept_t;

typedef struct {
  int     uid;
  int     wave;
  int     mtype;
  addr_t  addr;
  bit     managed;
  chunk_t want;
} mtype_load_t;

mtype_accept_t mtype_log          [$];
bit            mtype_logging;
int            mtype_cases_failed;

// Requests of the directed cluster, as its port accepts them
always @(posedge clk) begin
  if (rst_n && mtype_logging && s_core_valid[MTYPE_CLUSTER] && s_core_ready[MTYPE_CLUSTER]) begin
    mtype_accept_t e;
    e.cycle = cycle;
    e.op    = int'(s_core_op[2*MTYPE_CLUSTER+:2]);
    e.wave  = int'(s_core_wave[6*MTYPE_CLUSTER+:6]);
    e.mtype = int'(s_core_mtype[2*MTYPE_CLUSTER+:2]);
    e.addr  = s_core_addr[40*MTYPE_CLUSTER+:40];
    mtype_log.push_back(e);
  end
end

// =============================================================================
// Helpers
// =============================================================================

function automatic void mtype_fail(string check, string text);
  /*verilator no_inline_task*/
  named_fail({"mtype_merge.", check}, text);
endfunction

function automatic addr_t mtype_block(int b);
  return surface_base(MTYPE_SURFACE) + (addr_t'(b) << 8);
endfunction

function automatic chunk_t mtype_random_chunk();
  /*verilator no_inline_task*/
  chunk_t data;
  for (int i = 0; i < 16; i++) data[32*i+:32] = $urandom;
  return data;
endfunction

// Masked bytes of one chunk over a block image
function automatic zblock_t mtype_apply(zblock_t image, addr_t addr, mask_t mask, chunk_t data);
  /*verilator no_inline_task*/
  int offset;
  offset = 64 * int'(addr[7:6]);
  for (int i = 0; i < 64; i++) begin
    if (mask[i]) image[8*(offset+i)+:8] = data[8*i+:8];
  end
  return image;
endfunction

// Count of differing bytes and the first of them
function automatic string mtype_diff(logic [2047:0] seen, logic [2047:0] want, int bytes,
                                     addr_t base);
  /*verilator no_inline_task*/
  int wrong;
  int first;
  wrong = 0;
  first = -1;
  for (int i = 0; i < bytes; i++) begin
    if (seen[8*i+:8] != want[8*i+:8]) begin
      wrong++;
      if (first < 0) first = i;
    end
  end
  if (wrong == 0) return "no byte differs";
  return $sformatf(
      "%0d of %0d bytes differ, first %010h holds %02h, expected %02h",
      wrong,
      bytes,
      base + addr_t'(first),
      seen[8*first+:8],
      want[8*first+:8]
  );
endfunction

function automatic string mtype_type_name(int mtype);
  case (mtype)
    MTYPE_AGENT:  return "agent-coherent";
    MTYPE_SYSTEM: return "system-coherent";
    default:      return "uncached";
  endcase
endfunction

// Acceptance cycles of the logged requests
function automatic void mtype_print_log(string label);
  /*verilator no_inline_task*/
  foreach (mtype_log[i]) begin
    $display("[%0d] MTYPE_MERGE %s: accepted op %0d wave %0d %s at %010h", mtype_log[i].cycle,
             label, mtype_log[i].op, mtype_log[i].wave, mtype_type_name(mtype_log[i].mtype),
             mtype_log[i].addr);
  end
  mtype_log.delete();
endfunction

task automatic mtype_acquire(int c, int wave);
  /*verilator no_inline_task*/
  core_wait(c, core_fence(c, wave, SCOPE_AGENT, 1));
endtask

task automatic mtype_release(int c, int wave, int scope, output bit err);
  /*verilator no_inline_task*/
  int uid;
  uid = core_fence(c, wave, scope, 2);
  core_wait(c, uid);
  err = core_err(c, uid);
endtask

// Flush all, with every write at the L2 before it counted as in memory
task automatic mtype_flush(string check);
  /*verilator no_inline_task*/
  logic [31:0] data;
  longint start;
  longint flush_stamp;
  wait_all_idle();
  start = cycle;
  flush_stamp = stamp();
  apb_write(REG_MAINT_CMD, 32'h8000_0003);
  data = '0;
  while (!data[1] && (cycle - start < FLUSH_BUDGET)) begin
    apb_read(REG_MAINT_STATUS, data);
    last_progress = cycle;
  end
  if (!data[1]) begin
    mtype_fail(check, $sformatf("flush all not done in %0d cycles", FLUSH_BUDGET));
    return;
  end
  if (data[2]) mtype_fail(check, $sformatf("flush all ends with MAINT_STATUS %08h", data));
  model.flush_done(flush_stamp, stamp());
  apb_write(REG_MAINT_STATUS, 32'h6);
  apb_write(REG_IRQ_STATUS, 32'h8);
endtask

// Back-end read of a whole block against the expected image
task automatic mtype_backend_check(int c, string check, addr_t block, string label);
  /*verilator no_inline_task*/
  int uid;
  uid = zb_read(c, 3, block);
  zb_wait(c, uid);
  if (zb_error(c, uid)) begin
    mtype_fail(check, $sformatf("%s: back-end read of %010h answered with an error", label, block));
  end else if (zb_data(c, uid) != depth_expect[block]) begin
    mtype_fail(check, $sformatf(
               "%s: back-end read of %010h: %s",
               label,
               block,
               mtype_diff(
                   zb_data(c, uid), depth_expect[block], 256, block
               )
               ));
  end
endtask

// Code and payload of a block in memory through the reference codec, against
// the expected image and against the model's last writes
task automatic mtype_memory_check(string check, addr_t block, string label);
  /*verilator no_inline_task*/
  zdec_t decoded;
  logic [3:0] code;
  code = code_in_memory(MTYPE_SURFACE, block);
  decoded = thb_zcodec_ref_pkg::decode(code, depth_format[MTYPE_SURFACE],
                                       depth_clear[MTYPE_SURFACE], memory_block(block), 8'h00);
  if (decoded.fail) begin
    mtype_fail(check, $sformatf(
               "%s: code %s of %010h in memory does not decode its payload",
               label,
               thb_zcodec_ref_pkg::code_name(
                   code
               ),
               block
               ));
    return;
  end
  if (decoded.block != depth_expect[block]) begin
    mtype_fail(check, $sformatf(
               "%s: block %010h in memory (code %s): %s",
               label,
               block,
               thb_zcodec_ref_pkg::code_name(
                   code
               ),
               mtype_diff(
                   decoded.block, depth_expect[block], 256, block
               )
               ));
  end
  for (int i = 0; i < 256; i++) begin
    if (model.hist.exists(block + addr_t'(i))) begin
      void'(model.final_check(block + addr_t'(i), decoded.block[8*i+:8]));
    end
  end
endtask

// First line of a model message, without the history that follows it
function automatic string mtype_first_line(string text);
  int line_end;
  line_end = 0;
  while ((line_end < text.len()) && (text.getc(line_end) != "\n")) line_end++;
  return text.substr(0, line_end - 1);
endfunction

// Model mismatches of the case in one failed check, and its verdict line
function automatic void mtype_case_end(string name, string label, int mark);
  /*verilator no_inline_task*/
  int mismatches;
  model.drain();
  mismatches = model.held_errors.size();
  foreach (model.held_errors[i]) begin
    $display("MISMATCH %s: %s", name, mtype_first_line(model.held_errors[i]));
  end
  if (mismatches != 0) begin
    mtype_fail(
        {name, ".model"}, $sformatf(
        "%s: %0d mismatches, first %s", label, mismatches, mtype_first_line(model.held_errors[0])));
  end
  model.held_errors.delete();
  if (check_errors.size() != mark) mtype_cases_failed++;
  $display("[%0d] MTYPE_MERGE %-22s %s", cycle, name,
           (check_errors.size() == mark) ? "PASSED" : $sformatf("FAILED (%0d checks)",
                                                                check_errors.size() - mark));
endfunction

// =============================================================================
// Set-up
// =============================================================================

// A D24 surface with compress enable, every block written whole by a back
// end and flushed, so each block is managed and held compressed in memory
task automatic mtype_setup();
  /*verilator no_inline_task*/
  phase = "mtype merge set-up";
  describe_surface(MTYPE_SURFACE, `THB_ZFMT_D24, 1'b1, MTYPE_PITCH, MTYPE_HEIGHT, -1);
  program_surface(MTYPE_SURFACE);
  for (int b = 0; b < surface_blocks(MTYPE_SURFACE); b++) begin
    write_block(b % CLUSTERS, mtype_block(b), plane_block(depth_format[MTYPE_SURFACE]), 0);
  end
  wait_all_idle();
  mtype_flush("setup.flush");
  named_model_errors("mtype_merge.setup.model");
endtask

// =============================================================================
// Directed cases
// =============================================================================

// A system-coherent store of all 64 bytes allocates the WCB entry, and an
// agent-coherent store of another wavefront to the same chunk follows it in
// the next cycle. After an agent release of every cluster and a flush all,
// the block holds the agent store's bytes and nothing of the other.
task automatic mtype_case_system_store_first();
  /*verilator no_inline_task*/
  string name;
  string label;
  addr_t block;
  addr_t chunk;
  chunk_t wrong;
  chunk_t agent;
  int mark;
  name  = "system_store_first";
  label = "system-coherent store, then agent-coherent store of another wavefront";
  phase = "mtype merge system store first";
  mark  = check_errors.size();
  block = mtype_block(MTYPE_BLOCK_SYSTEM_STORE);
  chunk = block + 40'h40;
  wrong = mtype_random_chunk();
  agent = mtype_random_chunk();
  mtype_acquire(MTYPE_CLUSTER, 1);
  mtype_acquire(MTYPE_CLUSTER, 2);

  mtype_logging = 1'b1;
  void'(core_store(MTYPE_CLUSTER, 1, chunk, '1, wrong, MTYPE_SYSTEM, SCOPE_SYSTEM));
  void'(core_store(MTYPE_CLUSTER, 2, chunk, MTYPE_PARTIAL_MASK, agent, MTYPE_AGENT, SCOPE_AGENT));
  wait_all_idle();
  mtype_logging = 1'b0;
  mtype_print_log(name);
  depth_expect[block] = mtype_apply(depth_expect[block], chunk, MTYPE_PARTIAL_MASK, agent);

  settle(SCOPE_AGENT);
  mtype_flush({name, ".flush"});
  mtype_memory_check({name, ".memory"}, block, label);
  mtype_backend_check(MTYPE_CLUSTER, {name, ".backend"}, block, label);
  mtype_case_end(name, label, mark);
endtask

// An agent-coherent store with a partial mask, then a system-coherent store
// of all 64 bytes to the same chunk, back to back from one wavefront. The
// block keeps the agent store's bytes only.
task automatic mtype_case_agent_store_first();
  /*verilator no_inline_task*/
  string name;
  string label;
  addr_t block;
  addr_t chunk;
  chunk_t wrong;
  chunk_t agent;
  bit err;
  int mark;
  name  = "agent_store_first";
  label = "agent-coherent store, then system-coherent store of the same wavefront";
  phase = "mtype merge agent store first";
  mark  = check_errors.size();
  block = mtype_block(MTYPE_BLOCK_AGENT_STORE);
  chunk = block + 40'h80;
  wrong = mtype_random_chunk();
  agent = mtype_random_chunk();
  mtype_acquire(MTYPE_CLUSTER, 3);

  mtype_logging = 1'b1;
  void'(core_store(MTYPE_CLUSTER, 3, chunk, MTYPE_PARTIAL_MASK, agent, MTYPE_AGENT, SCOPE_AGENT));
  void'(core_store(MTYPE_CLUSTER, 3, chunk, '1, wrong, MTYPE_SYSTEM, SCOPE_SYSTEM));
  wait_all_idle();
  mtype_logging = 1'b0;
  mtype_print_log(name);
  depth_expect[block] = mtype_apply(depth_expect[block], chunk, MTYPE_PARTIAL_MASK, agent);

  mtype_release(MTYPE_CLUSTER, 3, SCOPE_AGENT, err);
  if (err) mtype_fail({name, ".release"}, {label, ": the agent release answered with an error"});
  mtype_backend_check(MTYPE_CLUSTER, {name, ".backend"}, block, label);
  mtype_flush({name, ".flush"});
  mtype_memory_check({name, ".memory"}, block, label);
  mtype_case_end(name, label, mark);
endtask

// After an agent acquire, two loads of one chunk from one wavefront, back to
// back, one system-coherent (agent scope) and one agent-coherent. The block
// is not cached after the flush, so the second arrives while the first
// one's miss is open.
task automatic mtype_case_loads(bit system_first);
  /*verilator no_inline_task*/
  string name;
  string label;
  addr_t block;
  addr_t chunk;
  int first;
  int second;
  int system_uid;
  int agent_uid;
  int mark;
  name = system_first ? "system_load_first" : "agent_load_first";
  label = system_first ? "system-coherent load, then agent-coherent load" :
      "agent-coherent load, then system-coherent load";
  phase = {"mtype merge ", system_first ? "system" : "agent", " load first"};
  mark = check_errors.size();
  block = mtype_block(system_first ? MTYPE_BLOCK_SYSTEM_LOAD : MTYPE_BLOCK_AGENT_LOAD);
  chunk = block + 40'hC0;
  mtype_acquire(MTYPE_CLUSTER, 4);

  mtype_logging = 1'b1;
  first = core_load(MTYPE_CLUSTER, 4, chunk, system_first ? MTYPE_SYSTEM : MTYPE_AGENT);
  second = core_load(MTYPE_CLUSTER, 4, chunk, system_first ? MTYPE_AGENT : MTYPE_SYSTEM);
  core_wait(MTYPE_CLUSTER, first);
  core_wait(MTYPE_CLUSTER, second);
  mtype_logging = 1'b0;
  mtype_print_log(name);
  $display("[%0d] MTYPE_MERGE %s: first load answered after %0d cycles, second after %0d", cycle,
           name, core_latency(MTYPE_CLUSTER, first), core_latency(MTYPE_CLUSTER, second));
  system_uid = system_first ? first : second;
  agent_uid  = system_first ? second : first;

  if (!core_err(MTYPE_CLUSTER, system_uid)) begin
    mtype_fail(
        {name, ".error"}, $sformatf(
        "%s: the system-coherent load of managed %010h answered without an error", label, chunk));
  end
  if (core_err(MTYPE_CLUSTER, agent_uid)) begin
    mtype_fail({name, ".error"}, $sformatf(
               "%s: the agent-coherent load of %010h answered with an error", label, chunk));
  end else if (core_chunk(MTYPE_CLUSTER, agent_uid) != depth_expect[block][8*192+:512]) begin
    mtype_fail({name, ".data"}, $sformatf(
               "%s: the agent-coherent load: %s",
               label,
               mtype_diff(
                   core_chunk(MTYPE_CLUSTER, agent_uid), depth_expect[block][8*192+:512], 64, chunk
               )
               ));
  end
  mtype_case_end(name, label, mark);
endtask

// On an agent-coherent page, an agent-coherent store with a partial mask and
// a system-coherent store of all 64 bytes to the same chunk, then a system
// release of the wavefront. Memory holds the system store when the release
// responds. It is read in the cycle the wait returns, at most one cycle after
// the response was taken.
task automatic mtype_case_system_release();
  /*verilator no_inline_task*/
  string name;
  string label;
  addr_t chunk;
  chunk_t agent;
  chunk_t system;
  chunk_t memory;
  bit err;
  int mark;
  name = "system_release";
  label = "agent-coherent store, system-coherent store, system release";
  phase = "mtype merge system release";
  mark = check_errors.size();
  chunk = MTYPE_PLAIN_BASE + 40'h40;
  agent = mtype_random_chunk();
  system = mtype_random_chunk();

  mtype_logging = 1'b1;
  void'(core_store(MTYPE_CLUSTER, 5, chunk, MTYPE_PARTIAL_MASK, agent, MTYPE_AGENT, SCOPE_AGENT));
  void'(core_store(MTYPE_CLUSTER, 5, chunk, '1, system, MTYPE_SYSTEM, SCOPE_SYSTEM));
  mtype_release(MTYPE_CLUSTER, 5, SCOPE_SYSTEM, err);
  memory = mem_chunk(chunk);
  mtype_logging = 1'b0;
  mtype_print_log(name);

  if (err) mtype_fail({name, ".release"}, {label, ": the system release answered with an error"});
  if (memory != system) begin
    mtype_fail({name, ".memory"}, $sformatf(
               "%s: when the release responded, memory chunk %s",
               label,
               mtype_diff(
                   memory, system, 64, chunk
               )
               ));
  end
  for (int i = 0; i < 64; i++) void'(model.final_check(chunk + addr_t'(i), memory[8*i+:8]));
  mtype_case_end(name, label, mark);
endtask

// =============================================================================
// Random phase
// =============================================================================

// Chunk i of the random targets: the lines of two managed blocks, then two
// lines of an agent-coherent page
function automatic addr_t mtype_random_target(int i);
  if (i < 4 * MTYPE_RANDOM_BLOCKS) return mtype_block(MTYPE_BLOCK_RANDOM) + addr_t'(64 * i);
  return MTYPE_RANDOM_PLAIN + addr_t'(64 * (i - 4 * MTYPE_RANDOM_BLOCKS));
endfunction

// Loads and stores of every memory type from several wavefronts of one
// cluster, issued in batches that the cluster model sends in order. Each
// batch ends with an agent release and back-end reads of the managed
// blocks. A wrong-type access to a managed block changes nothing, and a
// wrong-type load answers with an error.
task automatic mtype_random(int ops);
  /*verilator no_inline_task*/
  int c;
  int targets;
  int mark;
  int stores[3];
  int loads[3];
  int pairs;
  int last_target;
  int last_mtype;
  mtype_load_t open_loads[$];
  string name;
  bit err;
  name = "random";
  phase = "mtype merge random";
  mark = check_errors.size();
  c = MTYPE_RANDOM_CLUSTER;
  targets = 4 * MTYPE_RANDOM_BLOCKS + 2 * MTYPE_RANDOM_PLAIN_LINES;
  foreach (stores[m]) stores[m] = 0;
  foreach (loads[m]) loads[m] = 0;
  pairs = 0;
  last_target = -1;
  last_mtype = -1;
  for (int w = 0; w < MTYPE_RANDOM_WAVES; w++) mtype_acquire(c, w);

  for (int i = 0; i < ops; i++) begin
    int target;
    int wave;
    int mtype;
    addr_t addr;
    bit managed;
    target  = $urandom_range(targets - 1);
    wave    = $urandom_range(MTYPE_RANDOM_WAVES - 1);
    addr    = mtype_random_target(target);
    managed = target < 4 * MTYPE_RANDOM_BLOCKS;
    if ($urandom_range(1)) mtype = MTYPE_AGENT;
    else mtype = managed ? $urandom_range(MTYPE_SYSTEM, MTYPE_UNCACHED) : MTYPE_SYSTEM;
    if ((target == last_target) && (mtype != last_mtype)) pairs++;
    last_target = target;
    last_mtype  = mtype;

    // Store with a full or a random mask, or a load
    if ($urandom_range(1)) begin
      mask_t mask;
      chunk_t data;
      int scope;
      mask  = ($urandom_range(3) == 0) ? '1 : {$urandom, $urandom};
      data  = mtype_random_chunk();
      scope = (mtype == MTYPE_AGENT) ? $urandom_range(SCOPE_AGENT) : SCOPE_SYSTEM;
      void'(core_store(c, wave, addr, mask, data, mtype, scope));
      if (managed && (mtype == MTYPE_AGENT)) begin
        addr_t block;
        block = (addr >> 8) << 8;
        depth_expect[block] = mtype_apply(depth_expect[block], addr, mask, data);
      end
      stores[mtype]++;
    end else begin
      mtype_load_t l;
      l.wave = wave;
      l.mtype = mtype;
      l.addr = addr;
      l.managed = managed;
      l.want = managed ? depth_expect[(addr>>8)<<8][8*64*int'(addr[7:6])+:512] : '0;
      l.uid = core_load(
          c,
          wave,
          addr,
          mtype,
          (managed && (mtype != MTYPE_AGENT)) ? $urandom_range(
              SCOPE_AGENT, SCOPE_SYSTEM) : SCOPE_AGENT
      );
      open_loads.push_back(l);
      loads[mtype]++;
    end

    // End of a batch
    if ((i % MTYPE_RANDOM_BATCH == MTYPE_RANDOM_BATCH - 1) || (i == ops - 1)) begin
      wait_all_idle();
      foreach (open_loads[k]) begin
        mtype_load_t l;
        l = open_loads[k];
        if (l.managed && (l.mtype != MTYPE_AGENT)) begin
          if (!core_err(c, l.uid)) begin
            mtype_fail({name, ".error"}, $sformatf(
                       "%s load of managed %010h by wave %0d answered without an error",
                       mtype_type_name(
                           l.mtype
                       ),
                       l.addr,
                       l.wave
                       ));
          end
        end else if (core_err(c, l.uid)) begin
          mtype_fail({name, ".error"}, $sformatf(
                     "%s load of %010h by wave %0d answered with an error",
                     mtype_type_name(
                         l.mtype
                     ),
                     l.addr,
                     l.wave
                     ));
        end else if (l.managed && (core_chunk(c, l.uid) != l.want)) begin
          mtype_fail({name, ".data"}, $sformatf(
                     "agent-coherent load of %010h by wave %0d: %s",
                     l.addr,
                     l.wave,
                     mtype_diff(
                         core_chunk(c, l.uid), l.want, 64, l.addr
                     )
                     ));
        end
      end
      open_loads.delete();
      mtype_release(c, $urandom_range(MTYPE_RANDOM_WAVES - 1), SCOPE_AGENT, err);
      if (err) mtype_fail({name, ".release"}, "an agent release answered with an error");
      for (int b = 0; b < MTYPE_RANDOM_BLOCKS; b++) begin
        mtype_backend_check(c, {name, ".backend"}, mtype_block(MTYPE_BLOCK_RANDOM + b), $sformatf(
                            "after request %0d", i));
      end
    end
  end

  // Memory image of the random targets
  settle(SCOPE_AGENT);
  mtype_flush({name, ".flush"});
  for (int b = 0; b < MTYPE_RANDOM_BLOCKS; b++) begin
    mtype_memory_check({name, ".memory"}, mtype_block(MTYPE_BLOCK_RANDOM + b), "random phase");
  end
  for (int i = 0; i < 128 * MTYPE_RANDOM_PLAIN_LINES; i++) begin
    addr_t a;
    a = MTYPE_RANDOM_PLAIN + addr_t'(i);
    if (model.hist.exists(a)) void'(model.final_check(a, mem_read(a)));
  end
  $display(
      "MTYPE_MERGE random: %0d requests; stores %0d agent-coherent, %0d system-coherent, %0d uncached; loads %0d, %0d, %0d; %0d back-to-back pairs of two types on one chunk",
      ops, stores[0], stores[1], stores[2], loads[0], loads[1], loads[2], pairs);
  mtype_case_end(name, "random phase", mark);
endtask

// =============================================================================
// Memory type merge run
// =============================================================================

// +mtype_ops=N sets the length of the random phase
task automatic mtype_merge_run();
  /*verilator no_inline_task*/
  int ops;
  bit prune;
  if (!$value$plusargs("mtype_ops=%d", ops)) ops = MTYPE_RANDOM_OPS;
  mtype_cases_failed = 0;
  mtype_logging = 1'b0;
  model.hold_errors = 1'b1;
  prune = model.prune;

  // The random phase changes the type of chunks that pruning may already
  // have settled
  model.prune = 1'b0;
  mtype_setup();
  mtype_case_system_store_first();
  mtype_case_agent_store_first();
  mtype_case_loads(1'b1);
  mtype_case_loads(1'b0);
  mtype_case_system_release();
  mtype_random(ops);
  model.prune = prune;
  model.hold_errors = 1'b0;
  $display("mtype merge cases failed: %0d of 6", mtype_cases_failed);
endtask
