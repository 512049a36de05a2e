// =============================================================================
// tb_top_maint_phases.svh
// Maintenance commands during live traffic
// =============================================================================

localparam int MAINT_SURFACE          = 0;
localparam int MAINT_FLUSH_RANGE      = 1;
localparam int MAINT_INVALIDATE_RANGE = 2;
localparam int MAINT_FLUSH_ALL        = 3;
localparam int MAINT_INVALIDATE_ALL   = 4;
localparam int MAINT_FAST_CLEAR       = 5;
localparam int MAINT_DECOMPRESS       = 6;

// Random traffic uses waves 0 to 15
localparam int MAINT_WAVE             = 40;

bit maint_loads_only;
int maint_compared;

// =============================================================================
// Background traffic
// =============================================================================

function automatic void random_load(int c);
  /*verilator no_inline_task*/
  int mtype;
  addr_t a;
  a = random_address(mtype);

  // Back-end accesses are agent-coherent, so they stay on agent pages
  if ((mtype == MTYPE_AGENT) && ($urandom_range(3) == 0)) begin
    void'(zb_read(c, $urandom_range(3), (a >> 8) << 8));
  end else begin
    void'(core_load(c, $urandom_range(15), a, mtype, $urandom_range(2)));
  end
endfunction

// Every cluster and back end keeps its queue topped up until stopped
task automatic live_traffic_start(bit loads_only);
  /*verilator no_inline_task*/
  random_setup(1'b1);
  maint_loads_only = loads_only;
  traffic_stop = 1'b0;
  fork
    begin
      while (!traffic_stop) begin
        @(posedge clk);
        for (int c = 0; c < CLUSTERS; c++) begin
          if (core_queued(c) < 4) begin
            if (maint_loads_only) random_load(c);
            else random_core_op(c, 1'b0);
          end
          if ((zb_queued(c) < 2) && ($urandom_range(3) == 0) && !maint_loads_only) random_zb_op(c);
        end
      end
    end
  join_none
endtask

// The issuing thread may add one more request in the cycle it sees the stop
task automatic live_traffic_stop();
  /*verilator no_inline_task*/
  traffic_stop = 1'b1;
  wait_cycles(2);
  wait_all_idle();
  random_setup(1'b0);
endtask

// =============================================================================
// Memory image
// =============================================================================

// No write of the byte was accepted or became visible at or after the stamp
function automatic bit quiet_since(addr_t addr, longint start);
  /*verilator no_inline_task*/
  for (int i = model.first_live(addr); i < model.hist[addr].size(); i++) begin
    write_t w;
    if (model.hist[addr][i].wid == 0) continue;
    w = model.writes[model.hist[addr][i].wid];
    if (w.kind == W_CANCELLED) continue;
    if ((w.t_acc >= start) || (w.t_vis >= start)) return 1'b0;
  end
  return 1'b1;
endfunction

// Memory against the model for every unmanaged byte of [low, high) with no
// write since the stamp
task automatic compare_image(string name, addr_t low, addr_t high, longint start);
  /*verilator no_inline_task*/
  addr_t known[$];
  int compared;
  int skipped;
  model.drain();
  model.known_addresses(known);
  compared = 0;
  skipped  = 0;
  foreach (known[i]) begin
    if ((known[i] < low) || (known[i] >= high) || model.managed(known[i])) continue;
    if (!quiet_since(known[i], start)) begin
      skipped++;
      continue;
    end
    void'(model.final_check(known[i], mem_read(known[i])));
    compared++;
  end
  maint_compared += compared;
  $display("[%0d] %s: %0d bytes compared in memory, %0d written during the command", cycle, name,
           compared, skipped);
  if (compared == 0) check_fail($sformatf("%s: no byte compared in memory", name));
endtask

// =============================================================================
// Commands in traffic
// =============================================================================

// Stores still in a write-combining buffer are not at the L2, so the bytes
// compared are those written before a system release on every cluster.
// Traffic then starts again and the command is given inside it.
task automatic live_command(string name, int op, addr_t low, addr_t high, bit loads_only);
  /*verilator no_inline_task*/
  longint start;
  longint finish;
  bit done;
  bit failed;
  phase = $sformatf("maint %s", name);
  live_traffic_start(loads_only);
  wait_cycles(200 + $urandom_range(1000));
  live_traffic_stop();
  settle(SCOPE_SYSTEM);
  start = stamp();
  live_traffic_start(loads_only);
  wait_cycles(50 + $urandom_range(300));
  maint_range(op, low, high, done, failed);
  finish = stamp();
  live_traffic_stop();
  if (!done) return;
  if (failed) check_fail($sformatf("%s reports a failed write", name));
  if (op == MAINT_FLUSH_ALL) model.flush_done(start, finish);
  depth_hit($sformatf("maint.%s", name));
  compare_image(name, low, high, start);
endtask

// Dirty data from earlier rounds must be in memory before an invalidate,
// because the model cannot tell which of its writes the command drops
task automatic quiet_flush_all();
  /*verilator no_inline_task*/
  longint start;
  phase = "maint quiet flush all";
  settle(SCOPE_SYSTEM);
  start = stamp();
  flush_all();
  compare_image("quiet flush all", '0, '1, start);
endtask

// =============================================================================
// Surface commands
// =============================================================================

function automatic zblock_t clear_block(int n);
  /*verilator no_inline_task*/
  zblock_t data;
  for (int w = 0; w < 64; w++) begin
    if (depth_format[n] == `THB_ZFMT_D16) begin
      data[32*w+:32] = {depth_clear[n][15:0], depth_clear[n][15:0]};
    end else begin
      data[32*w+:32] = depth_clear[n];
    end
  end
  return data;
endfunction

task automatic write_layer(int n);
  /*verilator no_inline_task*/
  raster_patch(n, depth_tri_size[n]);
  for (int by = 0; by < depth_height[n]; by++) begin
    for (int bx = 0; bx < depth_pitch[n]; bx++) begin
      int c;
      c = $urandom_range(CLUSTERS - 1);
      wait_zb_room(c, 1'b0);
      write_block(c, surface_block(n, bx, by), thb_zraster_pkg::surface_block(bx, by),
                  $urandom_range(3));
    end
  end
  wait_all_idle();
endtask

function automatic addr_t surface_end(int n);
  return surface_base(n) + (addr_t'(surface_blocks(n)) << 8);
endfunction

task automatic read_back_surface(int n);
  /*verilator no_inline_task*/
  acquire_all();
  for (int b = 0; b < surface_blocks(n); b++) read_back_issue(surface_base(n) + (addr_t'(b) << 8));
  read_back_check();
endtask

// Every block must be stored raw with its own data
task automatic check_surface_raw(int n);
  /*verilator no_inline_task*/
  for (int b = 0; b < surface_blocks(n); b++) begin
    addr_t block;
    logic [3:0] code;
    block = surface_base(n) + (addr_t'(b) << 8);
    code  = code_in_memory(n, block);
    if (code != `THB_ZCODE_RAW) begin
      depth_fail($sformatf("decompress in place: block %010h keeps code %s", block,
                           thb_zcodec_ref_pkg::code_name(code)));
    end else if (memory_block(block) != depth_expect[block]) begin
      depth_fail($sformatf("decompress in place: block %010h is not its data in memory", block));
    end
  end
endtask

task automatic live_decompress(int n);
  /*verilator no_inline_task*/
  bit done;
  bit failed;
  phase = "maint decompress in place";
  write_layer(n);
  flush_all();
  check_surface(n);
  live_traffic_start(1'b0);
  wait_cycles(200 + $urandom_range(500));
  maint_range(MAINT_DECOMPRESS, surface_base(n), surface_end(n), done, failed);
  live_traffic_stop();
  if (!done) return;
  if (failed) check_fail("decompress in place reports a failed write");
  depth_hit("maint.decompress");
  flush_all();
  check_surface_raw(n);
  read_back_surface(n);
endtask

// A read and a small store to one block while its surface is cleared. The
// read may see the clear value or the store, never the old data.
task automatic live_fast_clear(int n);
  /*verilator no_inline_task*/
  addr_t block;
  addr_t word;
  logic [31:0] value;
  zblock_t cleared;
  zblock_t stored;
  int read_uid;
  int store_uid;
  bit done;
  bit failed;
  block_t data;
  phase = "maint fast clear";
  write_layer(n);
  block = surface_block(n, $urandom_range(depth_pitch[n] - 1), $urandom_range(depth_height[n] - 1));
  word = block + addr_t'(4 * $urandom_range(63));
  value = $urandom;
  cleared = clear_block(n);
  stored = cleared;
  stored[8*(word-block)+:32] = value;

  // Out of the L2 the read in the window fills the block, in it the read hits
  if ($urandom_range(1)) begin
    flush_range(block, block + 256);
    maint_wait("flush range");
  end
  live_traffic_start(1'b0);
  wait_cycles(100 + $urandom_range(300));

  // The model sees the clear as a write of every byte at the command's start
  for (int b = 0; b < surface_blocks(n); b++) begin
    addr_t each;
    each = surface_base(n) + (addr_t'(b) << 8);
    for (int k = 0; k < 4; k++) begin
      addr_t chunk;
      chunk = each + addr_t'(64 * k);
      if (model.needs_chunk(chunk)) model.touch_chunk(chunk, cleared[512*k+:512]);
      else for (int i = 0; i < 64; i++) model.host_write(chunk + addr_t'(i), cleared[512*k+8*i+:8], stamp());
    end
  end
  apb_write(REG_MAINT_CMD, 32'h8000_0000 | (32'(n) << 8) | 32'(MAINT_FAST_CLEAR));
  read_uid = zb_read(INJECTOR, 3, block);
  store_uid = core_store_word(INJECTOR, MAINT_WAVE, word, 64'(value), 4, MTYPE_AGENT, SCOPE_AGENT, 2);
  maint_wait("fast clear");
  zb_wait(INJECTOR, read_uid);
  core_wait(INJECTOR, store_uid);
  live_traffic_stop();
  depth_hit("maint.fast_clear");

  data = zb_data(INJECTOR, read_uid);
  if (zb_error(INJECTOR, read_uid)) begin
    depth_fail($sformatf("read of %010h during its fast clear: error response", block));
  end else begin
    for (int i = 0; i < 256; i++) begin
      if ((data[8*i+:8] != cleared[8*i+:8]) && (data[8*i+:8] != stored[8*i+:8])) begin
        depth_fail($sformatf("read of %010h during its fast clear: byte %0d is %02h, not the clear value or the store",
                             block, i, data[8*i+:8]));
        break;
      end
    end
  end
  if (core_err(INJECTOR, store_uid)) depth_fail($sformatf("store to %010h during its fast clear failed", word));

  for (int b = 0; b < surface_blocks(n); b++) depth_expect[surface_base(n) + (addr_t'(b) << 8)] = cleared;
  depth_expect[block] = stored;
  read_back_surface(n);
  flush_all();
  check_surface(n);
endtask

// =============================================================================
// Group
// =============================================================================

task automatic maint_commands_run();
  /*verilator no_inline_task*/
  addr_t pool;
  int rounds;
  if (!$value$plusargs("maint_rounds=%d", rounds)) rounds = 2;
  maint_compared = 0;
  depth_errors = 0;
  describe_surface(MAINT_SURFACE, `THB_ZFMT_D24, 1'b1, 4, 4, 1);
  program_surface(MAINT_SURFACE);
  pool = region_of(MTYPE_AGENT);

  for (int round = 0; round < rounds; round++) begin
    addr_t low;
    low = pool + addr_t'(128 * $urandom_range(POOL_LINES / 2));
    live_command("flush_range", MAINT_FLUSH_RANGE, low, low + addr_t'(128 * (POOL_LINES / 2)), 1'b0);
    live_command("flush_all", MAINT_FLUSH_ALL, '0, '1, 1'b0);
    quiet_flush_all();
    live_command("invalidate_range", MAINT_INVALIDATE_RANGE, low,
                 low + addr_t'(128 * (POOL_LINES / 2)), 1'b1);
    live_command("invalidate_all", MAINT_INVALIDATE_ALL, '0, '1, 1'b1);
  end

  live_fast_clear(MAINT_SURFACE);
  live_decompress(MAINT_SURFACE);
  final_image_unmanaged();

  foreach (check_errors[i]) depth_fail({"check: ", check_errors[i]});
  check_errors.delete();
  foreach (phase_errors[name]) begin
    $display("MAINT FAILURES %-36s %5d, first: %s", name, phase_errors[name], phase_first[name]);
  end
  foreach (depth_cover[name]) $display("COVER %-32s %0d", name, depth_cover[name]);
  $display("maintenance: %0d bytes compared in memory", maint_compared);
  if (depth_errors != 0) $fatal(1, "maintenance: %0d checks failed", depth_errors);
endtask

// The final image of final_image() without the managed blocks, whose memory
// holds their stored form
task automatic final_image_unmanaged();
  /*verilator no_inline_task*/
  longint start;
  phase = "maint final image";
  settle(SCOPE_SYSTEM);
  start = stamp();
  flush_all();
  compare_image("final image", '0, '1, start);
endtask
