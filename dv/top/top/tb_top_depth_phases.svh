// =============================================================================
// tb_top_depth_phases.svh
// Depth surface round trip, corners and figures
// =============================================================================

// =============================================================================
// Surfaces
// =============================================================================

typedef thb_zcodec_ref_pkg::zblock_t zblock_t;
typedef thb_zcodec_ref_pkg::zenc_t zenc_t;
typedef thb_zcodec_ref_pkg::zdec_t zdec_t;

localparam int SURFACES = 16;
localparam addr_t SURFACE_BASE = 40'h00_7000_0000;
localparam addr_t SURFACE_STRIDE = 40'h00_0004_0000;
localparam addr_t META_BASE = 40'h00_7800_0000;
localparam addr_t META_STRIDE = 40'h00_0000_2000;
localparam addr_t PLAIN_BASE = 40'h00_7C00_0000;
localparam addr_t PRESSURE_BASE = 40'h00_8000_0000;
localparam int PRESSURE_LINES = 36_864;

localparam logic [15:0] REG_MEM_RETRY = 16'h0104;
localparam logic [15:0] REG_MEM_TIMEOUT = 16'h0108;
localparam logic [15:0] REG_MAINT_START_LO = 16'h0204;
localparam logic [15:0] REG_MAINT_START_HI = 16'h0208;
localparam logic [15:0] REG_MAINT_END_LO = 16'h020C;
localparam logic [15:0] REG_MAINT_END_HI = 16'h0210;
localparam logic [15:0] REG_FIRST_ERR_INFO = 16'h0310;
localparam logic [15:0] REG_UE_COUNT = 16'h0318;
localparam logic [15:0] REG_ERRQ_STATUS = 16'h0320;
localparam logic [15:0] REG_ERRQ_INFO = 16'h032C;
localparam logic [15:0] REG_ERRQ_POP = 16'h0330;
localparam logic [15:0] REG_SURFACE = 16'h1000;

localparam int FILL_TARGET = 12;
localparam int BLOCK_READ_LATENCY = 100;
localparam real CODEC_RATE_TARGET = 0.25;
localparam int ERROR_SOURCE_TIMEOUT = 9;

// Codec rate walk
localparam addr_t RATE_BASE = 40'h00_7100_0000;
localparam addr_t RATE_STRIDE = 40'h00_0040_0000;
localparam int RATE_PITCH = 16;
localparam int RATE_READ_ROWS = 512;
localparam int RATE_WRITE_ROWS = 1024;
localparam int RATE_WALK_BLOCKS = 1280;
localparam int RATE_READ_LATENCY = 192;
localparam int RATE_WRITE_LATENCY = 96;
localparam int L2_BLOCKS = `THB_L2_SETS * `THB_L2_WAYS * PORTS / 2;
localparam int L2_SET_BLOCKS = `THB_L2_WAYS / 2;

// Entry roles
localparam int ROUND_TRIP_SURFACES = 10;
localparam int RAW_SURFACE = 9;
localparam int LATENCY_SURFACE = 10;
localparam int RATE_READ_A = 13;
localparam int RATE_WRITE = 14;
localparam int RATE_READ_B = 15;

addr_t         depth_base      [SURFACES];
logic   [ 1:0] depth_format    [SURFACES];
bit            depth_compress  [SURFACES];
int            depth_pitch     [SURFACES];
int            depth_height    [SURFACES];
logic   [31:0] depth_clear     [SURFACES];
int            depth_tri_size  [SURFACES];
zblock_t       depth_expect    [addr_t];
longint        depth_stored    [SURFACES];
longint        depth_write_bytes[SURFACES];
longint        depth_read_bytes[SURFACES];
int            depth_code_count[SURFACES][16];
int            depth_cover     [string];
int            depth_errors;
string         depth_failures  [$];
int            phase_errors    [string];
string         phase_first     [string];
int            depth_pressure_next;

function automatic addr_t surface_base(int n);
  return depth_base[n];
endfunction

function automatic addr_t surface_meta(int n);
  return META_BASE + addr_t'(n) * META_STRIDE;
endfunction

function automatic int surface_blocks(int n);
  return depth_pitch[n] * depth_height[n];
endfunction

function automatic addr_t surface_block(int n, int bx, int by);
  return surface_base(n) + (addr_t'(by * depth_pitch[n] + bx) << 8);
endfunction

function automatic int surface_of(addr_t addr);
  for (int n = 0; n < SURFACES; n++) begin
    if (depth_pitch[n] == 0) continue;
    if ((addr >= surface_base(n)) &&
        (longint'(addr - surface_base(n)) < longint'(surface_blocks(n)) * 256)) begin
      return n;
    end
  end
  return -1;
endfunction

// A metadata line of slice `port`: inside the metadata region of the 16
// surfaces, at slice * 64 within its 256 bytes (interface datasheet,
// Section 6)
function automatic bit is_meta_line_of(addr_t addr, int port);
  return (addr >= META_BASE) && (addr < (META_BASE + 16 * META_STRIDE)) &&
      (int'(addr[7:6]) == port);
endfunction

// Memory model that holds an address: a metadata line is carried by the port
// of the slice that owns it, every other line by the port of its slice
function automatic logic [1:0] port_of(addr_t addr);
  if ((addr >= META_BASE) && (addr < (META_BASE + 16 * META_STRIDE))) return addr[7:6];
  return slice_of(addr);
endfunction

// Metadata byte that holds the code of a block, and the nibble within it
function automatic addr_t code_byte(int n, addr_t block, output int high);
  /*verilator no_inline_task*/
  longint g;
  longint j;
  g = longint'(block - surface_base(n)) >> 8;
  j = g >> 2;
  high = int'(j % 2);
  return surface_meta(n) + addr_t'((j >> 7) * 256) + addr_t'(slice_of(block)) * 64 +
      addr_t'((j % 128) / 2);
endfunction

function automatic addr_t code_line(int n, addr_t block);
  int high;
  return (code_byte(n, block, high) >> 6) << 6;
endfunction

function automatic logic [3:0] code_in_memory(int n, addr_t block);
  /*verilator no_inline_task*/
  int high;
  logic [7:0] value;
  value = mem_read(code_byte(n, block, high));
  return high ? value[7:4] : value[3:0];
endfunction

function automatic zblock_t memory_block(addr_t block);
  /*verilator no_inline_task*/
  zblock_t data;
  for (int i = 0; i < 256; i++) data[8*i+:8] = mem_read(block + addr_t'(i));
  return data;
endfunction

// Metadata is written behind the block, never through the reference model
function automatic void memory_poke(addr_t addr, logic [7:0] value);
  /*verilator no_inline_task*/
  case (port_of(
      addr
  ))
    2'd0: g_port[0].u_mem.backdoor_write(addr, value);
    2'd1: g_port[1].u_mem.backdoor_write(addr, value);
    2'd2: g_port[2].u_mem.backdoor_write(addr, value);
    default: g_port[3].u_mem.backdoor_write(addr, value);
  endcase
endfunction

task automatic memory_clear_injections();
  /*verilator no_inline_task*/
  g_port[0].u_mem.clear_injections();
  g_port[1].u_mem.clear_injections();
  g_port[2].u_mem.clear_injections();
  g_port[3].u_mem.clear_injections();
endtask

function automatic void depth_hit(string name);
  /*verilator no_inline_task*/
  if (depth_cover.exists(name)) depth_cover[name]++;
  else depth_cover[name] = 1;
endfunction

// dv/known_failures.txt matches the name after CHECK FAILED
function automatic void depth_failed(string name, string text);
  /*verilator no_inline_task*/
  depth_errors++;
  depth_failures.push_back({name, ": ", text});
  if (depth_errors <= 40) $display("CHECK FAILED %s: [%0d] phase %s: %s", name, cycle, phase, text);
  if (!phase_errors.exists(phase)) begin
    phase_errors[phase] = 0;
    phase_first[phase]  = text;
  end
  phase_errors[phase]++;
endfunction

function automatic void depth_fail(string text);
  /*verilator no_inline_task*/
  depth_failed(phase_check_name(), text);
endfunction

function automatic bit zb_error(int c, int uid);
  /*verilator no_inline_task*/
  bit err;
  `THB_ZB_GET(c, err, result_err[uid])
  return err;
endfunction

function automatic block_t zb_data(int c, int uid);
  /*verilator no_inline_task*/
  block_t data;
  `THB_ZB_GET(c, data, result_data[uid])
  return data;
endfunction

function automatic string format_label(int n);
  return thb_zcodec_ref_pkg::format_name(depth_format[n]);
endfunction

// =============================================================================
// Memory port monitor
// =============================================================================

bit     rate_walk;
bit     rate_window;
longint rate_reads          [PORTS];
longint rate_writes         [PORTS];
bit     rate_fetched        [addr_t];
longint meta_reads;
longint evicted_blocks;
bit     count_evictions;
addr_t  held_line;
bit     held_armed;
bit     held_seen;
bit     held_open;
logic   [7:0] held_id;
longint held_return;
addr_t  watch_block;
longint watch_writes;
longint watch_first;

always @(posedge clk) begin
  if (rst_n) begin
    for (int p = 0; p < PORTS; p++) begin
      addr_t a;
      int n;
      if (m_axi_awvalid[p] && m_axi_awready[p]) begin
        a = m_axi_awaddr[40*p+:40];
        n = surface_of(a);
        if (n >= 0) begin
          depth_write_bytes[n] += (longint'(m_axi_awlen[8*p+:8]) + 1) << m_axi_awsize[3*p+:3];
          if (a[7:0] == 8'h00 && count_evictions) evicted_blocks++;
          if (held_armed && ((a >> 8) == (watch_block >> 8))) begin
            if (watch_writes == 0) watch_first = cycle;
            watch_writes++;
          end
          if (a[7:0] == 8'h00 && rate_window && (n == RATE_WRITE)) rate_writes[p]++;
        end
      end
      if (m_axi_arvalid[p] && m_axi_arready[p]) begin
        a = m_axi_araddr[40*p+:40];
        n = surface_of(a);
        if (n >= 0) begin
          depth_read_bytes[n] += (longint'(m_axi_arlen[8*p+:8]) + 1) << m_axi_arsize[3*p+:3];
          if (rate_walk && (n == RATE_READ_A || n == RATE_READ_B)) rate_fetched[a>>8] = 1'b1;
          if (a[7:0] == 8'h00 && rate_window && (n == RATE_READ_A || n == RATE_READ_B)) begin
            rate_reads[p]++;
          end
        end
        if ((a >= META_BASE) && (a < (META_BASE + 16 * META_STRIDE))) meta_reads++;
        if (held_armed && ((a >> 7) == (held_line >> 7)) && (p == int'(port_of(held_line)))) begin
          held_seen = 1'b1;
          held_open = 1'b1;
          held_id   = m_axi_arid[8*p+:8];
        end
      end
      if (held_open && m_axi_rvalid[p] && m_axi_rready[p] && m_axi_rlast[p] &&
          (m_axi_rid[8*p+:8] == held_id) && (p == int'(port_of(held_line)))) begin
        held_open   = 1'b0;
        held_return = cycle;
      end
    end
  end
end

// =============================================================================
// Back-end port monitor
// =============================================================================

// Both codec figures are also counted where the clusters see them: block
// read responses and write acknowledgements of the walk, by the slice of the
// block. The stall and idle counts show whether the back ends or the block
// set the pace.
addr_t  zb_tag_addr         [CLUSTERS][64];
int     zb_open             [CLUSTERS];
longint rate_read_done      [PORTS];
longint rate_write_acks     [PORTS];
longint rate_offered        [CLUSTERS];
longint rate_req_stall      [CLUSTERS];
longint rate_beat_stall     [CLUSTERS];
longint rate_req_idle       [CLUSTERS];
longint rate_rsp_beats      [CLUSTERS];
int     rate_open_max       [CLUSTERS];
longint rate_mem_r_beats    [PORTS];
longint rate_mem_w_beats    [PORTS];
int     rate_set_blocks     [PORTS * `THB_L2_SETS];
int     rate_full_sets;

// Request taken and first response beat, for one request at a time
longint zb_taken_cycle      [CLUSTERS];
longint zb_first_beat_cycle [CLUSTERS];

always @(posedge clk) begin
  if (!rst_n) begin
    foreach (zb_open[c]) zb_open[c] = 0;
  end else begin
    for (int c = 0; c < CLUSTERS; c++) begin
      addr_t a;
      int n;
      if (s_zb_valid[c] && s_zb_ready[c]) begin
        zb_tag_addr[c][int'(s_zb_tag[6*c+:6])] = s_zb_addr[40*c+:40];
        zb_open[c]++;
        zb_taken_cycle[c] = cycle;
        zb_first_beat_cycle[c] = 0;
      end
      if (s_zb_rsp_valid[c] && s_zb_rsp_ready[c] && (zb_first_beat_cycle[c] == 0)) begin
        zb_first_beat_cycle[c] = cycle;
      end
      if (s_zb_rsp_valid[c] && s_zb_rsp_ready[c] && s_zb_rsp_last[c]) begin
        zb_open[c]--;

        // Blocks of the walk completed in each set of each slice
        a = zb_tag_addr[c][int'(s_zb_rsp_tag[6*c+:6])];
        n = surface_of(a);
        if (rate_walk && ((n == RATE_READ_A) || (n == RATE_READ_B) || (n == RATE_WRITE))) begin
          int set;
          set = int'(slice_of(a)) * `THB_L2_SETS + int'((a >> 10) % `THB_L2_SETS);
          rate_set_blocks[set]++;
          if (rate_set_blocks[set] == L2_SET_BLOCKS) rate_full_sets++;
        end
        if (rate_window) begin
          a = zb_tag_addr[c][int'(s_zb_rsp_tag[6*c+:6])];
          n = surface_of(a);
          if (s_zb_rsp_write[c] && (n == RATE_WRITE)) rate_write_acks[slice_of(a)]++;
          if (!s_zb_rsp_write[c] && ((n == RATE_READ_A) || (n == RATE_READ_B))) begin
            rate_read_done[slice_of(a)]++;
          end
        end
      end
      if (rate_window) begin
        if (s_zb_valid[c] && s_zb_ready[c]) rate_offered[c]++;
        if (s_zb_valid[c] && !s_zb_ready[c]) rate_req_stall[c]++;
        if (s_zb_wvalid[c] && !s_zb_wready[c]) rate_beat_stall[c]++;
        if (!s_zb_valid[c]) rate_req_idle[c]++;
        if (s_zb_rsp_valid[c] && s_zb_rsp_ready[c]) rate_rsp_beats[c]++;
        if (zb_open[c] > rate_open_max[c]) rate_open_max[c] = zb_open[c];
      end
    end
    if (rate_window) begin
      for (int p = 0; p < PORTS; p++) begin
        if (m_axi_rvalid[p] && m_axi_rready[p]) rate_mem_r_beats[p]++;
        if (m_axi_wvalid[p] && m_axi_wready[p]) rate_mem_w_beats[p]++;
      end
    end
  end
end

// =============================================================================
// Surface set-up
// =============================================================================

task automatic describe_surface(int n, logic [1:0] fmt, bit compress, int pitch, int height,
                                int tri_size);
  /*verilator no_inline_task*/
  depth_base[n] = SURFACE_BASE + addr_t'(n) * SURFACE_STRIDE;
  depth_format[n] = fmt;
  depth_compress[n] = compress;
  depth_pitch[n] = pitch;
  depth_height[n] = height;
  depth_tri_size[n] = tri_size;
  case (fmt)
    `THB_ZFMT_D16: depth_clear[n] = 32'h0000_FFFF;
    `THB_ZFMT_D24: depth_clear[n] = 32'h00FF_FFFF;
    default:       depth_clear[n] = 32'h3F80_0000;
  endcase
endtask

function automatic logic [31:0] surface_ctrl(int n);
  return {26'd0, depth_format[n], 2'b00, depth_compress[n], 1'b1};
endfunction

// Every register of the entry, control last
task automatic write_entry(int n);
  addr_t base;
  addr_t meta;
  logic [15:0] entry;
  base  = surface_base(n);
  meta  = surface_meta(n);
  entry = REG_SURFACE + 16'(n * 32);
  apb_write(entry + 16'h04, {base[31:16], 16'h0000});
  apb_write(entry + 16'h08, {24'd0, base[39:32]});
  apb_write(entry + 16'h0C, {4'd0, 12'(depth_height[n]), 4'd0, 12'(depth_pitch[n])});
  apb_write(entry + 16'h10, depth_clear[n]);
  apb_write(entry + 16'h14, {meta[31:8], 8'h00});
  apb_write(entry + 16'h18, {24'd0, meta[39:32]});
  apb_write(entry + 16'h00, surface_ctrl(n));
endtask

task automatic program_surface(int n);
  /*verilator no_inline_task*/
  addr_t base;
  addr_t meta;
  logic [15:0] entry;
  logic [31:0] ctrl;
  logic [31:0] size;
  int groups;
  base  = surface_base(n);
  meta  = surface_meta(n);
  entry = REG_SURFACE + 16'(n * 32);
  ctrl  = surface_ctrl(n);
  size  = {4'd0, 12'(depth_height[n]), 4'd0, 12'(depth_pitch[n])};

  // Codes of every super-tile start as RAW
  groups = (surface_blocks(n) + 511) / 512;
  for (int i = 0; i < 256 * groups; i++) memory_poke(meta + addr_t'(i), 8'h00);

  write_entry(n);
  expect_register(entry + 16'h00, 32'hFFFF_FFFF, ctrl);
  expect_register(entry + 16'h04, 32'hFFFF_FFFF, {base[31:16], 16'h0000});
  expect_register(entry + 16'h08, 32'hFFFF_FFFF, {24'd0, base[39:32]});
  expect_register(entry + 16'h0C, 32'hFFFF_FFFF, size);
  expect_register(entry + 16'h10, 32'hFFFF_FFFF, depth_clear[n]);
  expect_register(entry + 16'h14, 32'hFFFF_FFFF, {meta[31:8], 8'h00});
  expect_register(entry + 16'h18, 32'hFFFF_FFFF, {24'd0, meta[39:32]});
  model.set_surface(n, ctrl, base, depth_pitch[n], depth_height[n]);
endtask

task automatic depth_setup();
  /*verilator no_inline_task*/
  phase = "depth set-up";

  // Round trip: three triangle sizes in each format, one uncompressed
  for (int f = 0; f < 3; f++) begin
    for (int s = 0; s < 3; s++) describe_surface(3 * f + s, 2'(f), 1'b1, 4, 4, s);
  end
  describe_surface(RAW_SURFACE, `THB_ZFMT_D24, 1'b0, 4, 4, 1);

  // Latency and corner blocks
  for (int f = 0; f < 3; f++) describe_surface(LATENCY_SURFACE + f, 2'(f), 1'b1, 16, 2, -1);

  // Codec rate, pitch of 16 blocks, placed past the other surfaces
  describe_surface(RATE_READ_A, `THB_ZFMT_D24, 1'b1, RATE_PITCH, RATE_READ_ROWS, -1);
  describe_surface(RATE_WRITE, `THB_ZFMT_D16, 1'b1, RATE_PITCH, RATE_WRITE_ROWS, -1);
  describe_surface(RATE_READ_B, `THB_ZFMT_D32F, 1'b1, RATE_PITCH, RATE_READ_ROWS, -1);
  depth_base[RATE_READ_A] = RATE_BASE;
  depth_base[RATE_WRITE]  = RATE_BASE + RATE_STRIDE;
  depth_base[RATE_READ_B] = RATE_BASE + 2 * RATE_STRIDE;

  for (int n = 0; n < SURFACES; n++) program_surface(n);
  depth_hit("depth.setup");
endtask

// =============================================================================
// Maintenance
// =============================================================================

task automatic maint_wait(string name);
  /*verilator no_inline_task*/
  logic [31:0] data;
  longint start;
  start = cycle;
  data  = '0;
  while (!data[1]) begin
    apb_read(REG_MAINT_STATUS, data);
    if (cycle - start > 600_000) $fatal(1, "%s not done after %0d cycles", name, cycle - start);
    last_progress = cycle;
  end
  if (data[2]) depth_fail($sformatf("%s reports a failed write", name));
  apb_write(REG_MAINT_STATUS, 32'h6);
  apb_write(REG_IRQ_STATUS, 32'h8);
endtask

task automatic flush_all();
  /*verilator no_inline_task*/
  longint flush_stamp;
  wait_all_idle();
  flush_stamp = stamp();
  apb_write(REG_MAINT_CMD, 32'h8000_0003);
  maint_wait("flush all");
  model.flush_done(flush_stamp, stamp());
endtask

// A case that must miss in the metadata cache flushes and then invalidates.
// Flush all leaves the metadata lines cached and clean (metadata cache
// datasheet, Section 5), and invalidate all drops them (interface datasheet,
// Section 7.1). Nothing is dirty by then, so the invalidate drops no data.
task automatic flush_drop_all();
  /*verilator no_inline_task*/
  flush_all();
  apb_write(REG_MAINT_CMD, 32'h8000_0004);
  maint_wait("invalidate all");
endtask

task automatic flush_range(addr_t start, addr_t stop);
  /*verilator no_inline_task*/
  apb_write(REG_MAINT_START_LO, {start[31:7], 7'd0});
  apb_write(REG_MAINT_START_HI, {24'd0, start[39:32]});
  apb_write(REG_MAINT_END_LO, {stop[31:7], 7'd0});
  apb_write(REG_MAINT_END_HI, {24'd0, stop[39:32]});
  apb_write(REG_MAINT_CMD, 32'h8000_0001);
endtask

// =============================================================================
// Writes and reads of blocks
// =============================================================================

// Grain 0 block, 1 lines, 2 chunks, 3 sectors. Sector writes skip sectors
// that already hold the new bytes, as a back end with per-sector dirty bits.
function automatic void write_block(int c, addr_t block, zblock_t data, int grain);
  /*verilator no_inline_task*/
  zblock_t previous;
  bit known;
  known  = depth_expect.exists(block);
  previous = known ? depth_expect[block] : '0;
  case (grain)
    0: void'(zb_write(c, 3, block, data, '1));
    1: for (int l = 0; l < 2; l++) void'(zb_write(c, 2, block + addr_t'(128 * l), data, '1));
    2: for (int k = 0; k < 4; k++) void'(zb_write(c, 1, block + addr_t'(64 * k), data, '1));
    default: begin
      for (int s = 0; s < 8; s++) begin
        if (known && (previous[256*s+:256] == data[256*s+:256])) continue;
        void'(zb_write(c, 0, block + addr_t'(32 * s), data, '1));
      end
    end
  endcase
  depth_expect[block] = data;
endfunction

// Loads of other lines keep the memory ports and the L2 busy
function automatic void pressure_step(int per_cluster);
  /*verilator no_inline_task*/
  for (int c = 0; c < CLUSTERS; c++) begin
    if (core_queued(c) < per_cluster) begin
      void'(core_load(c, depth_pressure_next % 16, PRESSURE_BASE +
                      addr_t'(depth_pressure_next) * 128, MTYPE_AGENT));
      depth_pressure_next++;
    end
  end
endfunction

task automatic wait_zb_room(int c, bit pressure);
  /*verilator no_inline_task*/
  while (zb_queued(c) > 8) begin
    @(posedge clk);
    if (pressure) pressure_step(2);
  end
endtask

// Every cluster acquires at agent scope on wave 0, so acknowledged writes bind
task automatic acquire_all();
  /*verilator no_inline_task*/
  int uid[CLUSTERS];
  wait_all_idle();
  for (int c = 0; c < CLUSTERS; c++) uid[c] = core_fence(c, 0, SCOPE_AGENT, 1);
  for (int c = 0; c < CLUSTERS; c++) core_wait(c, uid[c]);
endtask

typedef struct {
  bit    back_end;
  int    client;
  int    uid;
  addr_t block;
  int    offset;
  int    bytes;
} read_t;

read_t reads_open[$];

// One back-end size per block, and every chunk through a random cluster's L1
task automatic read_back_issue(addr_t block);
  /*verilator no_inline_task*/
  read_t r;
  int size;
  r.block = block;
  r.back_end = 1'b1;
  r.client = $urandom_range(CLUSTERS - 1);
  size = $urandom_range(3);
  r.bytes = zb_bytes(size);
  while (zb_queued(r.client) > 8) @(posedge clk);
  for (int offset = 0; offset < 256; offset += r.bytes) begin
    r.offset = offset;
    r.uid = zb_read(r.client, size, block + addr_t'(r.offset));
    reads_open.push_back(r);
  end

  r.back_end = 1'b0;
  r.bytes = 64;
  for (int offset = 0; offset < 256; offset += 64) begin
    r.offset = offset;
    r.client = $urandom_range(CLUSTERS - 1);
    while (core_queued(r.client) > 8) @(posedge clk);
    r.uid = core_load(r.client, 0, block + addr_t'(r.offset), MTYPE_AGENT);
    reads_open.push_back(r);
  end
endtask

task automatic read_back_check();
  /*verilator no_inline_task*/
  wait_all_idle();
  foreach (reads_open[i]) begin
    read_t r;
    bit err;
    logic [2047:0] data;
    logic [2047:0] region;
    r = reads_open[i];
    region = ((2048'(1) << (8 * r.bytes)) - 1) << (8 * r.offset);
    if (r.back_end) begin
      err  = zb_error(r.client, r.uid);
      data = zb_data(r.client, r.uid);
    end else begin
      err  = core_err(r.client, r.uid);
      data = '0;
      data[8*r.offset+:512] = core_chunk(r.client, r.uid);
    end
    if (err) begin
      depth_fail($sformatf("%s read of %010h: error response", r.back_end ? "back-end" : "cluster",
                           r.block + addr_t'(r.offset)));
    end else if (((data ^ depth_expect[r.block]) & region) != '0) begin
      depth_fail($sformatf("%s read of %0d bytes at %010h returns other data",
                           r.back_end ? "back-end" : "cluster", r.bytes, r.block +
                           addr_t'(r.offset)));
    end
  end
  if (reads_open.size() != 0) depth_hit("depth.read_back");
  reads_open.delete();
endtask

task automatic read_back(addr_t block);
  /*verilator no_inline_task*/
  read_back_issue(block);
  read_back_check();
endtask

// =============================================================================
// Codes in memory
// =============================================================================

// Code, payload and decode of one block against the reference codec
function automatic void check_block(int n, addr_t block);
  /*verilator no_inline_task*/
  zenc_t want;
  zdec_t decoded;
  zblock_t stored;
  logic [3:0] code;
  int sectors;
  want = thb_zcodec_ref_pkg::encode(depth_expect[block], depth_format[n], depth_clear[n], 8'h00);
  if (!depth_compress[n]) begin
    want.code    = `THB_ZCODE_RAW;
    want.sectors = 4'd8;
    want.payload = depth_expect[block];
  end
  code = code_in_memory(n, block);
  stored = memory_block(block);
  depth_code_count[n][want.code]++;
  depth_hit($sformatf("depth.code.%s.%s", format_label(n), thb_zcodec_ref_pkg::code_name(
                      want.code)));
  if (code != want.code) begin
    depth_fail($sformatf("surface %0d %s block %010h: code %s in memory, reference chooses %s", n,
                         format_label(n), block, thb_zcodec_ref_pkg::code_name(code),
                         thb_zcodec_ref_pkg::code_name(want.code)));
  end else begin
    sectors = int'(want.sectors);
    for (int s = 0; s < sectors; s++) begin
      if (stored[256*s+:256] != want.payload[256*s+:256]) begin
        depth_fail($sformatf("surface %0d block %010h code %s: payload sector %0d differs", n,
                             block, thb_zcodec_ref_pkg::code_name(code), s));
        break;
      end
    end
  end
  sectors = thb_zcodec_ref_pkg::code_sectors(code, depth_format[n]);
  depth_stored[n] += 32 * sectors;
  decoded = thb_zcodec_ref_pkg::decode(code, depth_format[n], depth_clear[n], stored, 8'h00);
  if (decoded.fail || (decoded.block != depth_expect[block])) begin
    depth_fail($sformatf("surface %0d block %010h: memory does not decode to the block (%s%s)",
                         n, block, thb_zcodec_ref_pkg::code_name(code), decoded.fail ?
                         ", consistency failure" : ""));
  end
endfunction

function automatic void check_surface(int n);
  /*verilator no_inline_task*/
  depth_stored[n] = 0;
  for (int k = 0; k < 16; k++) depth_code_count[n][k] = 0;
  for (int b = 0; b < surface_blocks(n); b++) begin
    addr_t block;
    block = surface_base(n) + (addr_t'(b) << 8);
    if (depth_expect.exists(block)) check_block(n, block);
  end
endfunction

function automatic void print_surface(int n);
  /*verilator no_inline_task*/
  string codes;
  int blocks;
  longint raw;
  codes  = "";
  blocks = 0;
  for (int k = 0; k < 16; k++) begin
    blocks += depth_code_count[n][k];
    if (depth_code_count[n][k] != 0) begin
      codes = {codes, $sformatf(" %s %0d", thb_zcodec_ref_pkg::code_name(4'(k)),
                                depth_code_count[n][k])};
    end
  end
  raw = 256 * blocks;
  $display("DRAM surface %2d %-4s %s: %4d blocks, %7d bytes stored of %7d raw (%5.1f%%), %0d written and %0d read at the ports;%s",
           n, format_label(n), depth_compress[n] ? "compressed  " : "uncompressed", blocks,
           depth_stored[n], raw, (raw == 0) ? 0.0 : 100.0 * real'(depth_stored[n]) / real'(raw),
           depth_write_bytes[n], depth_read_bytes[n], codes);
endfunction

// =============================================================================
// Round trip
// =============================================================================

function automatic void raster_patch(int n, int tri_size);
  /*verilator no_inline_task*/
  int triangles;
  thb_zraster_pkg::tri_size_t size;
  size = thb_zraster_pkg::tri_size_t'(tri_size);
  case (size)
    thb_zraster_pkg::TRI_LARGE:  triangles = 2 + $urandom_range(2);
    thb_zraster_pkg::TRI_MEDIUM: triangles = 6 + $urandom_range(10);
    default:                     triangles = 20 + $urandom_range(40);
  endcase
  thb_zraster_pkg::random_surface(depth_format[n], (depth_format[n] == `THB_ZFMT_D16) ? 64'hFFFF :
                                  longint'(depth_clear[n]), triangles, size);
endfunction

// Both layers cover every block, the second over the first once it is acknowledged
task automatic depth_round_trip(int pressure_lines);
  /*verilator no_inline_task*/
  zblock_t layer[addr_t];
  int grain_count[4];
  phase = "depth round trip";
  random_setup(1'b0);
  mem_latency(60, 30, 4);
  foreach (grain_count[g]) grain_count[g] = 0;

  for (int pass = 0; pass < 2; pass++) begin
    for (int n = 0; n < ROUND_TRIP_SURFACES; n++) begin
      raster_patch(n, depth_tri_size[n]);
      for (int by = 0; by < depth_height[n]; by++) begin
        for (int bx = 0; bx < depth_pitch[n]; bx++) begin
          layer[surface_block(n, bx, by)] = thb_zraster_pkg::surface_block(bx, by);
        end
      end
    end
    foreach (layer[block]) begin
      int c;
      int grain;
      c = $urandom_range(CLUSTERS - 1);
      grain = $urandom_range(3);
      grain_count[grain]++;
      wait_zb_room(c, 1'b1);
      write_block(c, block, layer[block], grain);
      pressure_step(2);
      @(posedge clk);
    end
    wait_all_idle();
  end
  foreach (grain_count[g]) if (grain_count[g] != 0) depth_hit($sformatf("depth.grain%0d", g));

  // Other lines push the surfaces out of the L2
  phase = "depth eviction pressure";
  evicted_blocks  = 0;
  count_evictions = 1'b1;
  for (int k = 0; k < pressure_lines; k++) begin
    while (core_queued(k % CLUSTERS) >= 6) @(posedge clk);
    void'(core_load(k % CLUSTERS, k % 16, PRESSURE_BASE + addr_t'(depth_pressure_next) * 128,
                    MTYPE_AGENT));
    depth_pressure_next++;
    if (k % CLUSTERS == CLUSTERS - 1) @(posedge clk);
    if (k % 4096 == 4095) $display("[%0d] depth: %0d lines of pressure issued", cycle, k + 1);
  end
  wait_all_idle();
  count_evictions = 1'b0;
  $display("[%0d] depth: %0d surface blocks written back by eviction, %0d lines of pressure",
           cycle, evicted_blocks, depth_pressure_next);
  if (evicted_blocks != 0) depth_hit("depth.evicted_by_pressure");

  // Metadata lines reach memory only with a flush
  phase = "depth codes";
  flush_all();
  for (int n = 0; n < ROUND_TRIP_SURFACES; n++) check_surface(n);

  phase = "depth read back";
  acquire_all();
  for (int n = 0; n < ROUND_TRIP_SURFACES; n++) begin
    for (int b = 0; b < surface_blocks(n); b++) begin
      read_back_issue(surface_base(n) + (addr_t'(b) << 8));
    end
  end
  read_back_check();
  mem_latency(192, 96, 8);
endtask

// =============================================================================
// Corner cases
// =============================================================================

// An edge along the tile diagonal from UL to LR puts both d = 0 reference
// pixels in one plane, so only d = 1 has monotone break points. The mirror
// image, an edge from UR to LL, leaves only d = 0.
task automatic case_corner_edge(bit mirror);
  /*verilator no_inline_task*/
  zblock_t blk;
  zenc_t enc;
  thb_zcodec_ref_pkg::region_t region;
  thb_zcodec_ref_pkg::two_fit_t other;
  logic [25:0] field;
  addr_t block;
  int uid;
  int x;
  bit want_d;
  phase = mirror ? "depth corner edge d0" : "depth corner edge";
  blk = '0;
  for (int j = 0; j < 8; j++) begin
    for (int i = 0; i < 8; i++) begin
      longint z;
      x = mirror ? 7 - i : i;
      if (x <= j) z = 24'hE8_0000 + 300 * x + 500 * j;
      else z = 24'hF0_0000 - 700 * x + 200 * j;
      thb_zcodec_ref_pkg::set_word(blk, `THB_ZFMT_D24, i, j, longint'(z));
    end
  end

  // Hand derivation: P2_8X8, a(j) = 7 - j stored by rows, d = 1, or d = 0
  // for the mirror image. The reference codec must agree, and its fit with
  // the other diagonal must fail.
  want_d = !mirror;
  field  = '0;
  for (int k = 0; k < 8; k++) field[3*k+1+:3] = 3'(7 - k);
  enc = thb_zcodec_ref_pkg::encode(blk, `THB_ZFMT_D24, depth_clear[LATENCY_SURFACE + 1], 8'h00);
  if ((enc.code != `THB_ZCODE_P2_8X8) || (enc.payload[0] != want_d) ||
      (enc.payload[26:1] != field)) begin
    $fatal(1, "corner edge block: reference codec gives %s d %0d field %07h, built for P2_8X8 d %0d field %07h",
           thb_zcodec_ref_pkg::code_name(enc.code), enc.payload[0], enc.payload[26:1], want_d,
           field);
  end
  region = thb_zcodec_ref_pkg::get_region(blk, `THB_ZFMT_D24, 0, 0, 8);
  other = thb_zcodec_ref_pkg::fit_two(region, 8, thb_zcodec_ref_pkg::value_width(`THB_ZFMT_D24),
                                      int'(!want_d), 22, 21, 15);
  if (other.ok) $fatal(1, "corner edge block: the reference codec also fits d %0d", !want_d);

  block = surface_block(LATENCY_SURFACE + 1, mirror ? 14 : 15, 1);
  write_block(3, block, blk, 0);
  wait_all_idle();
  flush_range(block, block + 256);
  maint_wait("flush range");
  acquire_all();
  uid = core_load(6, 0, block + 40'h40, MTYPE_AGENT);
  core_wait(6, uid);
  if (core_chunk(6, uid) != blk[512+:512]) depth_fail("corner edge block reads back wrong");

  // Code and payload in memory against the reference codec
  flush_all();
  check_block(LATENCY_SURFACE + 1, block);
  depth_hit(mirror ? "depth.corner_edge_d0" : "depth.corner_edge");
endtask

// Holds the next read of the block's metadata line for 2,500 cycles and
// watches the block's write-backs
task automatic hold_meta(int n, addr_t block);
  /*verilator no_inline_task*/
  held_line    = code_line(n, block);
  held_armed   = 1'b1;
  held_seen    = 1'b0;
  held_open    = 1'b0;
  held_return  = 0;
  watch_block  = block;
  watch_writes = 0;
  watch_first  = 0;
  mem_stall(held_line, 1'b0, 1, 2500);
endtask

// The eviction is known only by its write-back at the memory port
function automatic void expect_write_back(string name);
  /*verilator no_inline_task*/
  $display("[%0d] depth: %s: metadata read returned at %0d, %0d write-backs of %010h from %0d",
           cycle, name, held_return, watch_writes, watch_block, watch_first);
  if (watch_writes == 0) depth_fail($sformatf("%s: no write-back of %010h", name, watch_block));
endfunction

// The metadata read of the super-tile is held while its dirty block is flushed
task automatic case_evict_meta_miss();
  /*verilator no_inline_task*/
  int n;
  addr_t block;
  addr_t other;
  zblock_t data;
  int read_uid;
  longint start;
  phase = "depth eviction during metadata miss";
  n = 4;
  flush_drop_all();
  mem_latency(60, 30, 0);
  block = surface_base(n) + 40'h100;
  other = '0;
  for (int b = 0; b < surface_blocks(n); b++) begin
    addr_t a;
    a = surface_base(n) + (addr_t'(b) << 8);
    if ((a != block) && (slice_of(a) == slice_of(block)) &&
        (code_line(n, a) == code_line(n, block))) begin
      other = a;
    end
  end
  if (other == '0) $fatal(1, "no second block shares the metadata line of %010h", block);

  hold_meta(n, block);
  data = depth_expect[block];
  for (int i = 0; i < 64; i++) data[32*i+:32] = 32'h0040_0000 + 32'(3 * i);
  write_block(2, block, data, 0);
  read_uid = zb_read(5, 3, other);

  // Flush as soon as the metadata read is out
  start = cycle;
  while (!held_seen && (cycle - start < 3000)) @(posedge clk);
  if (!held_seen) begin
    depth_fail($sformatf("no metadata read of %010h within 3000 cycles", held_line));
  end else begin
    flush_range(block, block + 256);
    if (held_open) depth_hit("depth.evict_during_meta_miss");
    else depth_fail("the held metadata read returned before the flush started");
    maint_wait("flush range");
  end
  zb_wait(5, read_uid);
  if (zb_error(5, read_uid) || (zb_data(5, read_uid) != depth_expect[other])) begin
    depth_fail($sformatf("read of %010h while its metadata was held returns other data", other));
  end
  wait_all_idle();
  expect_write_back("eviction during metadata miss");
  held_armed = 1'b0;
  memory_clear_injections();
  mem_latency(192, 96, 8);
endtask

// The metadata read of the super-tile is held while loads to the block's L2
// set push the dirty block out by replacement
task automatic case_replace_meta_miss();
  /*verilator no_inline_task*/
  int n;
  addr_t block;
  addr_t other;
  zblock_t data;
  int read_uid;
  int load_uid[$];
  int load_owner[$];
  longint start;
  bit open_at_last;
  phase = "depth replacement during metadata miss";
  n = 5;
  flush_drop_all();
  mem_latency(60, 30, 0);
  block = surface_base(n) + 40'h200;
  other = '0;
  for (int b = 0; b < surface_blocks(n); b++) begin
    addr_t a;
    a = surface_base(n) + (addr_t'(b) << 8);
    if ((a != block) && (slice_of(a) == slice_of(block)) &&
        (code_line(n, a) == code_line(n, block))) begin
      other = a;
    end
  end
  if (other == '0) $fatal(1, "no second block shares the metadata line of %010h", block);

  hold_meta(n, block);
  data = depth_expect[block];
  for (int i = 0; i < 64; i++) data[32*i+:32] = 32'h0050_0000 + 32'(5 * i);
  write_block(2, block, data, 0);
  read_uid = zb_read(5, 3, other);

  start = cycle;
  while (!held_seen && (cycle - start < 3000)) @(posedge clk);
  if (!held_seen) begin
    depth_fail($sformatf("no metadata read of %010h within 3000 cycles", held_line));
  end else begin
    // More lines of the block's set and slice than the L2 has ways
    for (int k = 0; k < 2 * `THB_L2_WAYS; k++) begin
      addr_t a;
      int c;
      a = PRESSURE_BASE + 40'h0100_0000 + (addr_t'(k) << 19) + (addr_t'(block[18:10]) << 10);
      a[9:8] = a[9:8] ^ slice_of(a) ^ slice_of(block);
      c = k % CLUSTERS;
      load_uid.push_back(core_load(c, k % 16, a, MTYPE_AGENT));
      load_owner.push_back(c);
    end
    while ((core_queued(0) != 0) && held_open) @(posedge clk);
    open_at_last = held_open;
    foreach (load_uid[i]) core_wait(load_owner[i], load_uid[i]);
    if (open_at_last) depth_hit("depth.replace_meta_miss");
    else depth_fail("the held metadata read returned before the set loads were taken");
  end
  zb_wait(5, read_uid);
  if (zb_error(5, read_uid) || (zb_data(5, read_uid) != depth_expect[other])) begin
    depth_fail($sformatf("read of %010h while its metadata was held returns other data", other));
  end
  wait_all_idle();
  expect_write_back("replacement during metadata miss");
  held_armed = 1'b0;
  memory_clear_injections();
  mem_latency(192, 96, 8);
  flush_all();
  check_block(n, block);
  acquire_all();
  read_back(block);
endtask

// An eviction by replacement while the metadata read of its super-tile is
// held, and a fast clear of the surface started behind both. The eviction
// and its code update complete before the clear writes the code (interface
// datasheet, Section 5.3), so every block ends CLEAR. A read taken before
// the command may see the old data or the clear value, and requests taken
// after it see the cleared surface (Section 7.2).
task automatic case_evict_meta_miss_clear();
  /*verilator no_inline_task*/
  int n;
  addr_t block;
  addr_t other;
  zblock_t data;
  zblock_t old_other;
  zblock_t cleared;
  zblock_t written;
  int before_uid;
  int after_uid;
  addr_t third;
  int load_uid[$];
  int load_owner[$];
  longint start;
  longint clear_start;
  block_t seen;
  bit busy;
  phase = "depth eviction during metadata miss and fast clear";
  n = LATENCY_SURFACE + 2;
  flush_drop_all();
  mem_latency(60, 30, 0);
  block = surface_block(n, 5, 1);
  other = '0;
  for (int b = 0; b < surface_blocks(n); b++) begin
    addr_t a;
    a = surface_base(n) + (addr_t'(b) << 8);
    if ((a != block) && (slice_of(a) == slice_of(block)) &&
        (code_line(n, a) == code_line(n, block))) begin
      other = a;
    end
  end
  if (other == '0) $fatal(1, "no second block shares the metadata line of %010h", block);
  third = surface_block(n, 9, 1);

  // Both blocks hold data of their own before the case
  for (int i = 0; i < 64; i++) data[32*i+:32] = 32'h3F00_0000 + 32'(7 * i);
  write_block(1, other, data, 0);
  wait_all_idle();
  flush_drop_all();
  old_other = depth_expect[other];

  hold_meta(n, block);
  for (int i = 0; i < 64; i++) data[32*i+:32] = 32'h3F10_0000 + 32'(5 * i);
  write_block(2, block, data, 0);
  before_uid = zb_read(5, 3, other);

  start = cycle;
  while (!held_seen && (cycle - start < 3000)) @(posedge clk);
  if (!held_seen) begin
    depth_fail($sformatf("no metadata read of %010h within 3000 cycles", held_line));
    zb_wait(5, before_uid);
  end else begin
    // More lines of the block's set and slice than the L2 has ways
    for (int k = 0; k < 2 * `THB_L2_WAYS; k++) begin
      addr_t a;
      int c;
      a = PRESSURE_BASE + 40'h0200_0000 + (addr_t'(k) << 19) + (addr_t'(block[18:10]) << 10);
      a[9:8] = a[9:8] ^ slice_of(a) ^ slice_of(block);
      c = k % CLUSTERS;
      load_uid.push_back(core_load(c, k % 16, a, MTYPE_AGENT));
      load_owner.push_back(c);
    end

    // The clear starts once the set loads are done and the block's write is
    // acknowledged, while the read is held. An unacknowledged write could be
    // ordered on either side of the clear.
    busy = 1'b1;
    while (busy && held_open) begin
      @(posedge clk);
      busy = !zb_idle(2);
      for (int c = 0; c < CLUSTERS; c++) if (!core_idle(c)) busy = 1'b1;
    end

    // The model sees the clear as a write of every byte at the command
    cleared = clear_block(n);
    for (int b = 0; b < surface_blocks(n); b++) begin
      addr_t each;
      each = surface_base(n) + (addr_t'(b) << 8);
      for (int k = 0; k < 4; k++) begin
        addr_t chunk;
        chunk = each + addr_t'(64 * k);
        if (model.needs_chunk(chunk)) model.touch_chunk(chunk, cleared[512*k+:512]);
        else begin
          for (int i = 0; i < 64; i++) begin
            model.host_write(chunk + addr_t'(i), cleared[512*k+8*i+:8], stamp());
          end
        end
      end
      depth_expect[each] = cleared;
    end
    clear_start = cycle;
    apb_write(REG_MAINT_CMD, 32'h8000_0000 | (32'(n) << 8) | 32'd5);
    $display("[%0d] depth: fast clear of surface %0d started, %0d write-backs of %010h so far",
             cycle, n, watch_writes, block);
    if (held_open) depth_hit("depth.evict_meta_miss_fast_clear");
    else depth_fail("the held metadata read returned before the fast clear started");

    // Taken after the command: a read of the evicted block and a one-sector
    // write to a third block
    after_uid = zb_read(6, 3, block);
    written = cleared;
    written[255:0] = {8{32'h3F20_0000}};
    write_block(7, third, written, 3);
    maint_wait("fast clear");
    $display("[%0d] depth: fast clear from %0d done, metadata read returned at %0d", cycle,
             clear_start, held_return);
    foreach (load_uid[i]) core_wait(load_owner[i], load_uid[i]);

    zb_wait(5, before_uid);
    seen = zb_data(5, before_uid);
    if (zb_error(5, before_uid)) begin
      depth_fail($sformatf("read of %010h before the fast clear: error response", other));
    end else begin
      for (int i = 0; i < 256; i++) begin
        if ((seen[8*i+:8] != old_other[8*i+:8]) && (seen[8*i+:8] != cleared[8*i+:8])) begin
          depth_fail($sformatf("read of %010h before the fast clear: byte %0d is %02h, not the old data or the clear value",
                               other, i, seen[8*i+:8]));
          break;
        end
      end
    end
    zb_wait(6, after_uid);
    if (zb_error(6, after_uid) || (zb_data(6, after_uid) != cleared)) begin
      depth_fail($sformatf("read of %010h after the fast clear is not the clear value", block));
    end
  end
  wait_all_idle();
  expect_write_back("eviction during metadata miss and fast clear");
  held_armed = 1'b0;
  memory_clear_injections();
  mem_latency(192, 96, 8);

  // Every block CLEAR but the one written after the command
  flush_all();
  check_surface(n);
  acquire_all();
  read_back(block);
  read_back(other);
  read_back(third);
endtask

// Data requests park on a metadata read that times out
task automatic case_meta_timeout();
  /*verilator no_inline_task*/
  int n;
  addr_t blocks[$];
  addr_t line;
  int zb_uid[$];
  int core_uid[$];
  logic [31:0] data;
  bit found;
  phase = "depth metadata timeout";
  n = 7;
  flush_drop_all();
  line = '0;
  for (int b = 0; b < surface_blocks(n); b++) begin
    addr_t a;
    a = surface_base(n) + (addr_t'(b) << 8);
    if (line == '0) line = code_line(n, a);
    if ((code_line(n, a) == line) && (blocks.size() < 4)) blocks.push_back(a);
  end

  // 4 units of 64 cycles, no retry, the read held far past it
  apb_write(REG_MEM_RETRY, 32'd0);
  apb_write(REG_MEM_TIMEOUT, 32'd4);
  mem_stall(line, 1'b0, 8, 3000);
  foreach (blocks[i]) begin
    model.taint_line(blocks[i]);
    model.taint_line(blocks[i] + 128);
  end
  foreach (blocks[i]) zb_uid.push_back(zb_read(i, 3, blocks[i]));
  foreach (blocks[i]) core_uid.push_back(core_load(4 + i, 0, blocks[i] + 40'hC0, MTYPE_AGENT));
  foreach (blocks[i]) begin
    zb_wait(i, zb_uid[i]);
    core_wait(4 + i, core_uid[i]);
    if (!zb_error(i, zb_uid[i])) depth_fail($sformatf("back-end read of %010h: no error", blocks[i]));
    if (!core_err(4 + i, core_uid[i])) depth_fail($sformatf("load of %010h: no error", blocks[i]));
  end
  depth_hit("depth.meta_timeout_done");

  // Logged as an uncorrected memory timeout
  found = 1'b0;
  for (int k = 0; k < 32; k++) begin
    apb_read(REG_ERRQ_INFO, data);
    if (!data[31]) break;
    if (data[27:24] == 4'(ERROR_SOURCE_TIMEOUT)) found = 1'b1;
    apb_write(REG_ERRQ_POP, 32'h1);
  end
  if (!found) depth_fail("no memory timeout record in the error queue");
  apb_write(REG_FIRST_ERR_INFO, 32'h8000_0000);
  apb_write(REG_UE_COUNT, 32'h0);
  apb_write(REG_IRQ_STATUS, 32'h1F);

  wait_cycles(3500);
  memory_clear_injections();
  apb_write(REG_MEM_TIMEOUT, 32'h40);
  apb_write(REG_MEM_RETRY, 32'd3);
  last_progress = cycle;
endtask

// System-coherent and uncached accesses to a managed block fail and change nothing
task automatic case_wrong_type();
  /*verilator no_inline_task*/
  addr_t block;
  int uid[$];
  int owner[$];
  phase = "depth wrong memory type";
  block = surface_base(1) + 40'h300;
  acquire_all();
  owner = '{2, 3, 4, 5};
  uid.push_back(core_load(2, 1, block, MTYPE_SYSTEM));
  uid.push_back(core_store_word(3, 1, block + 40'h48, 64'hDEAD_BEEF_0BAD_F00D, 8, MTYPE_UNCACHED,
                                SCOPE_AGENT, 2));
  uid.push_back(core_atomic(4, 1, block + 40'h90, AMO_ADD, 1, 64'h1, 64'h0, MTYPE_SYSTEM));
  uid.push_back(core_load(5, 1, block + 40'hC0, MTYPE_UNCACHED, SCOPE_SYSTEM));
  foreach (uid[i]) begin
    core_wait(owner[i], uid[i]);
    if (!core_err(owner[i], uid[i])) depth_fail($sformatf("access %0d to a managed block: no error", i));
  end
  acquire_all();
  read_back(block);
  depth_hit("depth.wrong_type");
endtask

// A new layer of every block of the surface, dirty in the L2 and acknowledged.
// Sector writes are left out, because they skip sectors that already hold the
// new bytes and can leave a block clean with its old code.
task automatic rewrite_layer(int n);
  raster_patch(n, depth_tri_size[n]);
  for (int by = 0; by < depth_height[n]; by++) begin
    for (int bx = 0; bx < depth_pitch[n]; bx++) begin
      int c;
      c = $urandom_range(CLUSTERS - 1);
      wait_zb_room(c, 1'b0);
      write_block(c, surface_block(n, bx, by), thb_zraster_pkg::surface_block(bx, by),
                  $urandom_range(2));
    end
  end
  wait_all_idle();
endtask

// Flush of the surface, then its codes and payloads against the reference
// codec and every block read back through the L1s. The flush all that
// follows the range flush writes back the metadata lines.
task automatic flush_check_surface(int n, string name);
  flush_range(surface_base(n), surface_base(n) + (addr_t'(surface_blocks(n)) << 8));
  maint_wait(name);
  flush_all();
  check_surface(n);
  acquire_all();
  for (int b = 0; b < surface_blocks(n); b++) read_back_issue(surface_base(n) + (addr_t'(b) << 8));
  read_back_check();
endtask

// Entry writes while dirty lines of the surface sit in the L2, with no
// traffic in flight. A write of the entry's own values changes nothing, so
// the flush stores the codes the reference codec chooses. With compress
// enable cleared the blocks stay managed and every eviction stores them raw
// with code RAW, and with it set again they are compressed on their next
// eviction (interface datasheet, Surface Table and Depth Surfaces).
task automatic case_surface_rewrite();
  int n;
  int raw_blocks;
  n = 3;
  phase = "depth surface entry rewrite";

  rewrite_layer(n);
  write_entry(n);
  flush_check_surface(n, "flush after the same entry");
  depth_hit("depth.rewrite_same");

  rewrite_layer(n);
  depth_compress[n] = 1'b0;
  apb_write(REG_SURFACE + 16'(n * 32), surface_ctrl(n));
  flush_check_surface(n, "flush with compression off");
  depth_hit("depth.rewrite_raw");

  rewrite_layer(n);
  depth_compress[n] = 1'b1;
  apb_write(REG_SURFACE + 16'(n * 32), surface_ctrl(n));
  flush_check_surface(n, "flush with compression on again");
  raw_blocks = depth_code_count[n][`THB_ZCODE_RAW];
  if (raw_blocks == surface_blocks(n)) begin
    depth_fail($sformatf("surface %0d with compression on again: the reference codec stores every block RAW, so the case shows nothing",
                         n));
  end
  depth_hit("depth.rewrite_compress");
endtask

// =============================================================================
// Figures
// =============================================================================

// A line of an unmanaged page in the slice of the block, at the same offset
function automatic addr_t plain_twin(addr_t block);
  /*verilator no_inline_task*/
  addr_t a;
  a = PLAIN_BASE + (block & 40'hF_FFFF);
  a[9:8] = a[9:8] ^ slice_of(a) ^ slice_of(block);
  return a;
endfunction

task automatic measure_fill_latency();
  /*verilator no_inline_task*/
  logic [3:0] codes[$];
  addr_t blocks[$];
  int worst;
  int next;
  phase = "depth fill latency";
  thb_zcodec_stim_pkg::cases.delete();
  thb_zcodec_stim_pkg::build_directed();
  codes = '{`THB_ZCODE_RAW, `THB_ZCODE_CLEAR, `THB_ZCODE_P1_8X8, `THB_ZCODE_P2_8X8,
            `THB_ZCODE_P1_4X4, `THB_ZCODE_PX_4X4, `THB_ZCODE_OFS12, `THB_ZCODE_OFS16};

  // One block of every code each format can take
  for (int f = 0; f < 3; f++) begin
    int n;
    n = LATENCY_SURFACE + f;
    next = 0;
    foreach (codes[k]) begin
      foreach (thb_zcodec_stim_pkg::cases[i]) begin
        zenc_t enc;
        if ((thb_zcodec_stim_pkg::cases[i].fmt != 2'(f)) ||
            (thb_zcodec_stim_pkg::cases[i].poison != 0)) begin
          continue;
        end
        enc = thb_zcodec_ref_pkg::encode(thb_zcodec_stim_pkg::cases[i].block, 2'(f),
                                         depth_clear[n], 8'h00);
        if (enc.code != codes[k]) continue;
        write_block(next % CLUSTERS, surface_block(n, next, 0), thb_zcodec_stim_pkg::cases[i].block,
                    0);
        blocks.push_back(surface_block(n, next, 0));
        next++;
        break;
      end
    end
  end

  // Full-range jumps in each half of a D16 block, checked with the final codes
  next = 0;
  foreach (thb_zcodec_stim_pkg::cases[i]) begin
    if ((thb_zcodec_stim_pkg::cases[i].kind != thb_zcodec_stim_pkg::KIND_D16_JUMP) ||
        (next == depth_pitch[LATENCY_SURFACE])) begin
      continue;
    end
    write_block(next % CLUSTERS, surface_block(LATENCY_SURFACE, next, 1),
                thb_zcodec_stim_pkg::cases[i].block, 0);
    next++;
  end
  if (next != 0) depth_hit("depth.d16_jump");
  mem_latency(120, 60, 0);

  // Same slice, same offset, idle block, one load at a time. Both lines of a
  // managed block are filled together, so each line needs its own flush.
  worst = -1000;
  for (int line = 0; line < 2; line++) begin
    flush_all();
    acquire_all();
    foreach (blocks[i]) begin
      addr_t a;
      addr_t twin;
      int c;
      int uid;
      longint raw;
      longint packed_fill;
      longint memory_bytes;
      longint code_reads;
      int n;
      n = surface_of(blocks[i]);
      a = blocks[i] + addr_t'(128 * line);
      twin = plain_twin(a);
      c = (2 * i + line) % CLUSTERS;
      uid = core_load(c, 2, twin, MTYPE_AGENT);
      core_wait(c, uid);
      raw = core_latency(c, uid);
      wait_cycles(20);
      memory_bytes = depth_read_bytes[n];
      code_reads = meta_reads;
      uid = core_load(c, 2, a, MTYPE_AGENT);
      core_wait(c, uid);
      packed_fill = core_latency(c, uid);

      // A load that reads no memory measures no fill, and one that reads its
      // metadata line measures a metadata miss as well
      if (depth_read_bytes[n] == memory_bytes) begin
        depth_fail($sformatf("load of %010h read no memory, so it is not a fill", a));
        continue;
      end
      if (meta_reads != code_reads) begin
        depth_fail($sformatf("load of %010h read its metadata line, so it is not a fill from a cached code",
                             a));
        continue;
      end
      if (core_chunk(c, uid) != depth_expect[blocks[i]][1024*line+:512]) begin
        depth_fail($sformatf("fill of %010h returns other data", a));
      end
      $display("FIGURE compressed fill %-4s %-6s line %0d: %0d cycles, raw %0d, difference %0d (target at most %0d)",
               format_label(n), thb_zcodec_ref_pkg::code_name(
               thb_zcodec_ref_pkg::encode(depth_expect[blocks[i]], depth_format[n], depth_clear[n],
                                          8'h00).code), line, packed_fill, raw, packed_fill - raw,
               FILL_TARGET);
      if (packed_fill - raw > worst) worst = int'(packed_fill - raw);
      if (packed_fill - raw > FILL_TARGET) begin
        depth_failed($sformatf("fill_latency.%s.%s.line%0d", format_label(n),
                               thb_zcodec_ref_pkg::code_name(thb_zcodec_ref_pkg::encode(
                               depth_expect[blocks[i]], depth_format[n], depth_clear[n], 8'h00).code),
                               line),
                     $sformatf("fill of %010h is %0d cycles slower than raw", a, packed_fill - raw));
      end
      depth_hit("depth.fill_latency");
      wait_cycles(20);
    end
  end
  if (worst == -1000) $display("FIGURE compressed fill, worst: no valid sample");
  else begin
    $display("FIGURE compressed fill, worst: %0d cycles over raw (target at most %0d)", worst,
             FILL_TARGET);
  end
  measure_block_read(blocks);
  mem_latency(192, 96, 8);
endtask

// A back end reads each block whole, after the same read of an unmanaged
// block of its slice. The metadata lines stay cached from the fills above.
task automatic measure_block_read(addr_t blocks[$]);
  /*verilator no_inline_task*/
  int worst;
  phase = "depth block read";
  mem_latency(BLOCK_READ_LATENCY, 60, 0);
  flush_all();
  acquire_all();
  worst = -1000;
  foreach (blocks[i]) begin
    addr_t twin;
    int c;
    int n;
    int uid;
    longint raw;
    longint packed_read;
    longint memory_bytes;
    longint code_reads;
    string code;
    n = surface_of(blocks[i]);
    code = thb_zcodec_ref_pkg::code_name(thb_zcodec_ref_pkg::encode(
           depth_expect[blocks[i]], depth_format[n], depth_clear[n], 8'h00).code);
    twin = plain_twin(blocks[i]);
    c = i % CLUSTERS;
    uid = zb_read(c, 3, twin);
    zb_wait(c, uid);
    raw = zb_first_beat_cycle[c] - zb_taken_cycle[c];
    wait_cycles(20);
    memory_bytes = depth_read_bytes[n];
    code_reads = meta_reads;
    uid = zb_read(c, 3, blocks[i]);
    zb_wait(c, uid);
    packed_read = zb_first_beat_cycle[c] - zb_taken_cycle[c];

    // Same rules for a sample as the fills above
    if (depth_read_bytes[n] == memory_bytes) begin
      depth_failed("block_read.sample", $sformatf("block read of %010h read no memory",
                                                  blocks[i]));
      continue;
    end
    if (meta_reads != code_reads) begin
      depth_failed("block_read.sample", $sformatf("block read of %010h read its metadata line",
                                                  blocks[i]));
      continue;
    end
    if (zb_error(c, uid) || (zb_data(c, uid) != depth_expect[blocks[i]])) begin
      depth_failed("block_read.data", $sformatf("block read of %010h returns other data",
                                                blocks[i]));
    end
    $display("FIGURE block read %-4s %-6s: %0d cycles, raw %0d, difference %0d (target at most %0d)",
             format_label(n), code, packed_read, raw, packed_read - raw, FILL_TARGET);
    if (packed_read - raw > worst) worst = int'(packed_read - raw);
    if (packed_read - raw > FILL_TARGET) begin
      depth_failed($sformatf("block_read.%s.%s", format_label(n), code),
                   $sformatf("256-byte read of %010h is %0d cycles slower than raw", blocks[i],
                             packed_read - raw));
    end
    depth_hit("depth.block_read");
    wait_cycles(20);
  end
  if (worst == -1000) $display("FIGURE block read, worst: no valid sample");
  else begin
    $display("FIGURE block read, worst: %0d cycles over raw at memory latency %0d (target at most %0d)",
             worst, BLOCK_READ_LATENCY, FILL_TARGET);
  end
endtask

// A plane of random gradients, which every format stores compressed
function automatic zblock_t plane_block(logic [1:0] fmt);
  /*verilator no_inline_task*/
  zblock_t blk;
  longint unsigned origin;
  longint step_x;
  longint step_y;
  blk = '0;
  case (fmt)
    `THB_ZFMT_D16: origin = 64'h4000 + longint'($urandom_range(16'h7FFF));
    `THB_ZFMT_D24: origin = 64'h40_0000 + longint'($urandom_range(24'h3F_FFFF));
    default:       origin = 64'h3F00_0000 + longint'($urandom_range(24'h3F_FFFF));
  endcase
  step_x = longint'($urandom_range(1, 60));
  step_y = longint'($urandom_range(1, 60));
  for (int y = 0; y < 8; y++) begin
    for (int x = 0; x < thb_zraster_pkg::block_w(fmt); x++) begin
      thb_zcodec_ref_pkg::set_word(blk, fmt, x, y, origin + step_x * x + step_y * y);
    end
  end
  return blk;
endfunction

// Large triangles, each 4 by 4 patch rasterized alone. A block that the
// reference codec stores RAW or CLEAR is replaced by a plane, because a RAW
// block bypasses the decoder and a CLEAR one reads no memory.
function automatic void rate_content(int n, ref zblock_t content[addr_t]);
  /*verilator no_inline_task*/
  for (int py = 0; py < depth_height[n] / 4; py++) begin
    for (int px = 0; px < depth_pitch[n] / 4; px++) begin
      thb_zraster_pkg::random_surface(depth_format[n], (depth_format[n] == `THB_ZFMT_D16) ?
                                      64'hFFFF : longint'(depth_clear[n]), 2 + $urandom_range(2),
                                      thb_zraster_pkg::TRI_LARGE);
      for (int by = 0; by < 4; by++) begin
        for (int bx = 0; bx < 4; bx++) begin
          zblock_t blk;
          zenc_t enc;
          blk = thb_zraster_pkg::surface_block(bx, by);
          enc = thb_zcodec_ref_pkg::encode(blk, depth_format[n], depth_clear[n], 8'h00);
          while ((enc.code == `THB_ZCODE_RAW) || (enc.code == `THB_ZCODE_CLEAR)) begin
            blk = plane_block(depth_format[n]);
            enc = thb_zcodec_ref_pkg::encode(blk, depth_format[n], depth_clear[n], 8'h00);
          end
          content[surface_block(n, 4 * px + bx, 4 * py + by)] = blk;
        end
      end
    end
  end
endfunction

// A block as the block would store it: the reference payload in its first
// sectors and the reference code in its metadata nibble
function automatic void store_encoded(int n, addr_t block, zblock_t data);
  /*verilator no_inline_task*/
  zenc_t enc;
  addr_t code_addr;
  logic [7:0] code_value;
  int high;
  enc = thb_zcodec_ref_pkg::encode(data, depth_format[n], depth_clear[n], 8'h00);
  for (int i = 0; i < 32 * int'(enc.sectors); i++) begin
    memory_poke(block + addr_t'(i), enc.payload[8*i+:8]);
  end
  code_addr  = code_byte(n, block, high);
  code_value = mem_read(code_addr);
  if (high) code_value[7:4] = enc.code;
  else code_value[3:0] = enc.code;
  memory_poke(code_addr, code_value);
  for (int k = 0; k < 4; k++) begin
    if (model.needs_chunk(block + addr_t'(64 * k))) begin
      model.touch_chunk(block + addr_t'(64 * k), data[512*k+:512]);
    end
  end
  depth_expect[block] = data;
endfunction

// Part q of a surface cut into bands of rows, walked by rows or by columns
typedef addr_t block_list_t[$];

function automatic block_list_t walk(int n, int q, int parts, bit vertical);
  /*verilator no_inline_task*/
  block_list_t order;
  int rows;
  rows = depth_height[n] / parts;
  if (vertical) begin
    for (int bx = 0; bx < depth_pitch[n]; bx++)
    for (int by = q * rows; by < (q + 1) * rows; by++) order.push_back(surface_block(n, bx, by));
  end else begin
    for (int by = q * rows; by < (q + 1) * rows; by++)
    for (int bx = 0; bx < depth_pitch[n]; bx++) order.push_back(surface_block(n, bx, by));
  end
  return order;
endfunction

// Part of a band of 512 KB, which holds one block of every set of every
// slice, from one of eight starting points. With sixteen walks starting at
// the eight points of each walk direction, every set fills at the same pace.
function automatic block_list_t band_part(block_list_t band, int start);
  /*verilator no_inline_task*/
  block_list_t part;
  for (int i = 0; i < RATE_WALK_BLOCKS; i++) begin
    part.push_back(band[(start * band.size() / 8 + i) % band.size()]);
  end
  return part;
endfunction

// Every back end alternates whole-block reads of a compressed surface and
// whole-block writes of another, so the read data and write data channels of
// every slice can run at one block every four cycles. Nothing of the three
// surfaces is cached at the start, so every read fetches and decodes its
// block. The window opens once every set of every slice holds as many
// completed blocks of the walk as it has way pairs, so from then on every
// read and write evicts a block, and the dirty ones go through the
// compressors.
task automatic measure_codec_rate();
  /*verilator no_inline_task*/
  zblock_t content[addr_t];
  addr_t reads[CLUSTERS][$];
  addr_t writes[CLUSTERS][$];
  bit walked[addr_t];
  int total_reads;
  int done;
  longint start;
  longint window_open;
  longint window_close;
  longint window;
  real rate;
  real lowest;
  phase = "depth codec rate set-up";

  // Even back ends walk rows, odd ones walk columns, each in a band of 512 KB
  total_reads = 0;
  for (int c = 0; c < CLUSTERS; c++) begin
    reads[c] = band_part(walk((c < 4) ? RATE_READ_A : RATE_READ_B, c % 4, 4, c % 2), c / 2);
    writes[c] = band_part(walk(RATE_WRITE, c, CLUSTERS, c % 2), c / 2 + 4);
    total_reads += reads[c].size();
    foreach (reads[c][i]) walked[reads[c][i]] = 1'b1;
  end
  if (2 * CLUSTERS * RATE_WALK_BLOCKS < L2_BLOCKS + 2048) begin
    $fatal(1, "codec rate walk of %0d blocks leaves no window past the L2 fill",
           2 * CLUSTERS * RATE_WALK_BLOCKS);
  end

  // Read blocks stored compressed through the memory backdoor
  rate_content(RATE_READ_A, content);
  rate_content(RATE_READ_B, content);
  foreach (content[block]) begin
    if (walked.exists(block)) store_encoded(surface_of(block), block, content[block]);
  end
  content.delete();
  rate_content(RATE_WRITE, content);

  // Nothing cached, nothing dirty
  flush_all();
  phase = "depth codec rate";
  random_setup(1'b0);
  mem_latency(RATE_READ_LATENCY, RATE_WRITE_LATENCY, 0);
  foreach (rate_set_blocks[set]) rate_set_blocks[set] = 0;
  rate_full_sets = 0;
  for (int p = 0; p < PORTS; p++) begin
    rate_reads[p] = 0;
    rate_writes[p] = 0;
    rate_read_done[p] = 0;
    rate_write_acks[p] = 0;
    rate_mem_r_beats[p] = 0;
    rate_mem_w_beats[p] = 0;
  end
  for (int c = 0; c < CLUSTERS; c++) begin
    rate_offered[c] = 0;
    rate_req_stall[c] = 0;
    rate_beat_stall[c] = 0;
    rate_req_idle[c] = 0;
    rate_rsp_beats[c] = 0;
    rate_open_max[c] = 0;
  end
  rate_fetched.delete();
  rate_walk = 1'b1;
  start = cycle;
  window_open = 0;
  window_close = 0;
  done = 0;
  while (done < CLUSTERS) begin
    done = 0;
    for (int c = 0; c < CLUSTERS; c++) begin
      if ((reads[c].size() == 0) && (writes[c].size() == 0)) begin
        if (zb_queued(c) == 0) done++;
        continue;
      end
      if (zb_queued(c) >= 4) continue;
      if (reads[c].size() >= writes[c].size()) begin
        void'(zb_read(c, 3, reads[c].pop_front()));
      end else begin
        addr_t block;
        block = writes[c].pop_front();
        write_block(c, block, content[block], 0);
      end
    end
    if ((window_open == 0) && (rate_full_sets == PORTS * `THB_L2_SETS)) begin
      rate_window = 1'b1;
      window_open = cycle;
    end

    // The window closes when the first back end runs out of blocks
    if (rate_window && (done != 0)) begin
      rate_window  = 1'b0;
      window_close = cycle;
    end
    @(posedge clk);
  end
  wait_all_idle();
  rate_walk = 1'b0;
  $display("[%0d] depth: codec rate walk of %0d block reads and %0d block writes took %0d cycles, window %0d to %0d, %0d reads fetched from memory, %0d of %0d sets full when the window opened",
           cycle, total_reads, total_reads, cycle - start, window_open, window_close,
           rate_fetched.size(), (window_open == 0) ? rate_full_sets : PORTS * `THB_L2_SETS,
           PORTS * `THB_L2_SETS);
  if (window_open == 0) depth_fail("the L2 never filled with blocks of the codec rate walk");

  // Both figures over one window, per slice
  if (rate_fetched.size() != total_reads) begin
    depth_fail($sformatf("%0d of the %0d block reads of the codec rate walk fetched no block, so not all depth traffic missed",
                         total_reads - rate_fetched.size(), total_reads));
  end
  window = window_close - window_open;
  if (window < 256) depth_fail($sformatf("codec rate window of %0d cycles is too short", window));
  if (window < 1) window = 1;

  // What the back ends offered, and where they waited
  for (int c = 0; c < CLUSTERS; c++) begin
    $display("RATE back end %0d: %0d requests taken in %0d cycles, request held %0d, write beat held %0d, no request %0d, %0d response beats, at most %0d of 64 tags open",
             c, rate_offered[c], window, rate_req_stall[c], rate_beat_stall[c], rate_req_idle[c],
             rate_rsp_beats[c], rate_open_max[c]);
  end
  for (int p = 0; p < PORTS; p++) begin
    $display("RATE memory port %0d: %0.3f read beats and %0.3f write beats a cycle, %0d payload reads and %0d payload writes of the walk",
             p, real'(rate_mem_r_beats[p]) / real'(window), real'(rate_mem_w_beats[p]) /
             real'(window), rate_reads[p], rate_writes[p]);
  end

  // Cluster port figures, and the blocks through each codec at the memory
  // port. A count within one block of the target rate passes, because the
  // window edges cut a full channel's blocks.
  lowest = 1.0;
  for (int p = 0; p < PORTS; p++) begin
    rate = real'(rate_read_done[p]) / real'(window);
    $display("FIGURE decompressor rate, slice %0d: %0.3f blocks a cycle at the cluster ports, %0d block reads in %0d cycles, %0d payload reads at the memory port (target at least %0.2f)",
             p, rate, rate_read_done[p], window, rate_reads[p], CODEC_RATE_TARGET);
    if (real'(rate_read_done[p] + 1) < CODEC_RATE_TARGET * real'(window)) begin
      depth_failed($sformatf("codec_rate.slice%0d.decompressor_cluster", p),
                   $sformatf("decompressor rate of slice %0d at the cluster ports %0.3f under target",
                             p, rate));
    end
    if (real'(rate_reads[p] + 1) < CODEC_RATE_TARGET * real'(window)) begin
      depth_failed($sformatf("codec_rate.slice%0d.decompressor_memory", p),
                   $sformatf("decompressor rate of slice %0d at the memory port %0.3f under target",
                             p, real'(rate_reads[p]) / real'(window)));
    end
    if (rate < lowest) lowest = rate;
    rate = real'(rate_write_acks[p]) / real'(window);
    $display("FIGURE compressor rate, slice %0d: %0.3f blocks a cycle at the cluster ports, %0d block writes in %0d cycles, %0d write-backs at the memory port (target at least %0.2f)",
             p, rate, rate_write_acks[p], window, rate_writes[p], CODEC_RATE_TARGET);
    if (real'(rate_write_acks[p] + 1) < CODEC_RATE_TARGET * real'(window)) begin
      depth_failed($sformatf("codec_rate.slice%0d.compressor_cluster", p),
                   $sformatf("compressor rate of slice %0d at the cluster ports %0.3f under target",
                             p, rate));
    end
    if (real'(rate_writes[p] + 1) < CODEC_RATE_TARGET * real'(window)) begin
      depth_failed($sformatf("codec_rate.slice%0d.compressor_memory", p),
                   $sformatf("compressor rate of slice %0d at the memory port %0.3f under target",
                             p, real'(rate_writes[p]) / real'(window)));
    end
    if (rate < lowest) lowest = rate;
  end
  $display("FIGURE codec rate, lowest at the cluster ports: %0.3f blocks a cycle (target at least %0.2f)",
           lowest, CODEC_RATE_TARGET);
  depth_hit("depth.codec_rate");
  mem_latency(192, 96, 8);
endtask

// =============================================================================
// Run
// =============================================================================

// A run of one phase (+depth_only) checks only the cover points of that phase
function automatic void depth_report(string only);
  /*verilator no_inline_task*/
  string names[$];
  bit missed;
  case (only)
    "rate": names = '{"depth.setup", "depth.codec_rate"};
    "fill": names = '{"depth.setup", "depth.fill_latency", "depth.d16_jump", "depth.block_read"};
    "rewrite":
    names = '{"depth.setup", "depth.rewrite_same", "depth.rewrite_raw", "depth.rewrite_compress"};
    default:
    names = '{
        "depth.setup",
        "depth.grain0",
        "depth.grain1",
        "depth.grain2",
        "depth.grain3",
        "depth.read_back",
        "depth.corner_edge",
        "depth.corner_edge_d0",
        "depth.evict_during_meta_miss",
        "depth.replace_meta_miss",
        "depth.evict_meta_miss_fast_clear",
        "depth.meta_timeout_done",
        "depth.rewrite_same",
        "depth.rewrite_raw",
        "depth.rewrite_compress",
        "depth.fill_latency",
        "depth.d16_jump",
        "depth.block_read",
        "depth.codec_rate"
    };
  endcase
  foreach (names[i]) begin
    $display("COVER %-32s %0d", names[i], depth_cover.exists(names[i]) ? depth_cover[names[i]] : 0);
    if (!depth_cover.exists(names[i])) depth_fail($sformatf("cover point %s missed", names[i]));
  end
  foreach (depth_cover[name]) begin
    if (name.substr(0, 10) == "depth.code.") $display("COVER %-32s %0d", name, depth_cover[name]);
  end

  // Every format must have compressed blocks to check, or the run proves nothing
  for (int f = 0; f < 3; f++) begin
    if (only != "") break;
    missed = 1;
    for (int n = 0; n < ROUND_TRIP_SURFACES; n++) begin
      if (depth_format[n] != 2'(f) || !depth_compress[n]) continue;
      for (int k = 1; k < 16; k++) if (depth_code_count[n][k] != 0) missed = 0;
    end
    if (missed) depth_fail($sformatf("no %s block chose a compressed code",
                                     thb_zcodec_ref_pkg::format_name(2'(f))));
  end
  for (int n = 0; n < SURFACES; n++) print_surface(n);
  foreach (phase_errors[name]) begin
    $display("DEPTH FAILURES %-36s %5d, first: %s", name, phase_errors[name], phase_first[name]);
  end
endfunction

// Plain reset. The first-cycle and ready checks belong to the raw-path run.
task automatic depth_reset();
  /*verilator no_inline_task*/
  logic [31:0] data;
  longint released;
  phase = "depth reset";
  rst_n <= 1'b0;
  repeat (20) @(posedge clk);
  model.reset(stamp());
  rst_n <= 1'b1;
  released = cycle;
  data = '0;
  while (!data[0]) begin
    apb_read(REG_STATUS, data);
    if (cycle - released > INIT_LIMIT + 8) begin
      $fatal(1, "STATUS.INIT_DONE not set %0d cycles after reset", cycle - released);
    end
  end
  init_seen = 1'b1;
  last_progress = cycle;
endtask

// +depth_only=rate, fill or rewrite runs the set-up and that phase alone
task automatic depth_run();
  /*verilator no_inline_task*/
  int pressure_lines;
  string only;
  if (!$value$plusargs("depth_pressure=%d", pressure_lines)) pressure_lines = PRESSURE_LINES;
  if (!$value$plusargs("depth_only=%s", only)) only = "";
  if ((only != "") && (only != "rate") && (only != "fill") && (only != "rewrite")) begin
    $fatal(1, "unknown depth phase %s: +depth_only=rate, fill or rewrite", only);
  end
  depth_errors = 0;
  depth_pressure_next = 0;
  depth_reset();
  depth_setup();
  if (only == "") begin
    depth_round_trip(pressure_lines);
    case_corner_edge(1'b0);
    case_corner_edge(1'b1);
    case_evict_meta_miss();
    case_replace_meta_miss();
    case_evict_meta_miss_clear();
    case_meta_timeout();
  end
  if ((only == "") || (only == "rewrite")) case_surface_rewrite();
  if ((only == "") || (only == "fill")) measure_fill_latency();
  if ((only == "") || (only == "rate")) measure_codec_rate();

  phase = "depth final codes";
  flush_all();
  for (int n = ROUND_TRIP_SURFACES; n < SURFACES; n++) check_surface(n);
  if (only == "") check_surface(4);
  check_port_rules();
  depth_report(only);
  if (only == "") case_wrong_type();
  model.drain();
  $display("checks %0d, bytes checked %0d, accepted requests %0d", model.checks_done,
           model.bytes_checked, handshakes);
  if (only != "") $display("only the %s phase of the depth run was run", only);

  // Verdict over the depth checks and the checks of the shared tasks
  foreach (depth_failures[i]) check_errors.push_back(depth_failures[i]);
  run_verdict();
endtask
