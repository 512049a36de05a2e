// =============================================================================
// tb_top_miss_phases.svh
// Misses in flight, response stalls and fill order
// =============================================================================

// =============================================================================
// Constants and state
// =============================================================================

// Line streams. Each cluster starts 64 sets after the one before, so the
// eight streams never keep every way of one set pending at once.
localparam addr_t MISS_BASE = 40'h01_0000_0000;
localparam addr_t MISS_CLUSTER_SPAN = 40'h00_0101_0000;
localparam int MISS_READ_LATENCY = 192;
localparam int MISS_QUEUE = 8;
localparam int MISS_RAMP = 1500;
localparam int MISS_WINDOW = 6000;
localparam real MISS_IN_FLIGHT_TARGET = 96.0;
localparam real MISS_BYTES_TARGET = 0.9 * 64.0;

// Stall run
localparam addr_t STALL_BASE = 40'h01_8000_0000;
localparam addr_t STALL_KIND_SPAN = 40'h00_0040_0000;
localparam int STALLED = 0;
localparam int STALL_HIT_LINES = 512;
localparam int STALL_SHARED_LINES = 8;
localparam int STALL_BLOCKS = 8;
localparam int STALL_QUEUE = 4;
localparam int STALL_RAMP = 1000;
localparam int STALL_WINDOW = 2500;
localparam int STALL_SETTLE = 400;
localparam int STALL_RECOVERY = 20_000;
localparam real STALL_THROUGHPUT_SHARE = 0.9;

// Address kinds of the stall run
localparam int KIND_MISS = 0;
localparam int KIND_HIT = 1;
localparam int KIND_SHARED = 2;
localparam int KIND_BLOCK = 3;

// Fill order cases
localparam addr_t FILL_ORDER_BASE = 40'h01_C000_0000;
localparam int FILL_ORDER_HITS = 24;
localparam int FILL_ORDER_HOLD = 1500;
localparam int FILL_ORDER_WAVE = 7;

int     held_cluster = -1;
bit     miss_window;
longint miss_open         [   PORTS];
longint miss_open_sum     [   PORTS];
longint miss_r_beats      [   PORTS];
longint miss_core_bytes   [   PORTS];
longint miss_region_bytes;
addr_t  miss_tag_addr     [CLUSTERS] [512];
bit     miss_tag_load     [CLUSTERS] [512];
longint stall_own_loads;
longint stall_held_taken;
longint stall_fetched     [  addr_t];
bit     stall_paused;
int     stall_next_miss   [CLUSTERS];
int     stall_next_hit    [CLUSTERS];

// =============================================================================
// Monitors
// =============================================================================

// Reads in flight at each memory port, AR accepted to last R beat
always @(posedge clk) begin
  if (!rst_n) begin
    foreach (miss_open[p]) miss_open[p] = 0;
  end else begin
    for (int p = 0; p < PORTS; p++) begin
      if (m_axi_arvalid[p] && m_axi_arready[p]) begin
        miss_open[p]++;
        if ((m_axi_araddr[40*p+:40] >= STALL_BASE) && (m_axi_araddr[40*p+:40] < FILL_ORDER_BASE) &&
            !stall_fetched.exists(
                m_axi_araddr[40*p+:40] >> 7
            )) begin
          stall_fetched[m_axi_araddr[40*p+:40]>>7] = cycle;
        end
        if ((m_axi_araddr[40*p+:40] >= MISS_BASE) && (m_axi_araddr[40*p+:40] < STALL_BASE)) begin
          miss_region_bytes += (longint'(m_axi_arlen[8*p+:8]) + 1) << m_axi_arsize[3*p+:3];
        end
      end
      if (m_axi_rvalid[p] && m_axi_rready[p] && m_axi_rlast[p]) miss_open[p]--;
      if (miss_window) begin
        miss_open_sum[p] += miss_open[p];
        if (m_axi_rvalid[p] && m_axi_rready[p]) miss_r_beats[p]++;
      end
    end
  end
end

// Load responses at the cluster ports, by the slice of their line
always @(posedge clk) begin
  if (rst_n) begin
    for (int c = 0; c < CLUSTERS; c++) begin
      int tag;
      addr_t a;
      if (s_core_valid[c] && s_core_ready[c]) begin
        tag = int'(s_core_tag[9*c+:9]);
        miss_tag_addr[c][tag] = s_core_addr[40*c+:40];
        miss_tag_load[c][tag] = (s_core_op[2*c+:2] == 2'(OP_LOAD));
      end
      if (s_core_rsp_valid[c] && s_core_rsp_ready[c]) begin
        tag = int'(s_core_rsp_tag[9*c+:9]);
        a   = miss_tag_addr[c][tag];
        if (miss_window && miss_tag_load[c][tag]) begin
          miss_core_bytes[slice_of(a)] += 64;
          if ((c != STALLED) && (a >= STALL_BASE) && (a < FILL_ORDER_BASE) && (stall_kind(
                  a
              ) <= KIND_HIT)) begin
            stall_own_loads++;
          end
        end
        if ((c == held_cluster) && (held_cluster >= 0)) stall_held_taken++;
      end
    end
  end
end

// The port checkers allow response ready low for 64 cycles. The held cluster
// breaks that rule on purpose, so its count is cleared between clock edges.
always @(negedge clk) begin
  if (held_cluster >= 0) begin
    `THB_CORE(held_cluster, u_port_chk.ready_low = 0)
    `THB_ZB(held_cluster, u_port_chk.ready_low = 0)
  end
end

function automatic void hold_responses(int c, bit hold);
  /*verilator no_inline_task*/
  core_knobs(c, 0, hold ? 0 : 100);
  zb_knobs(c, 0, 0, hold ? 0 : 100);
  if (hold) held_cluster = c;
  else held_cluster = -1;
endfunction

function automatic void miss_window_clear();
  /*verilator no_inline_task*/
  for (int p = 0; p < PORTS; p++) begin
    miss_open_sum[p]   = 0;
    miss_r_beats[p]    = 0;
    miss_core_bytes[p] = 0;
  end
  stall_own_loads = 0;
endfunction

// =============================================================================
// Line reads in flight
// =============================================================================

function automatic addr_t miss_line(int c, int k);
  /*verilator no_inline_task*/
  return MISS_BASE + addr_t'(c) * MISS_CLUSTER_SPAN + (addr_t'(k) << 7);
endfunction

// Every cluster streams both chunks of fresh agent-coherent lines, so every
// line is one L1 miss and one L2 miss. The figures are taken in one window
// after the ramp.
// A figure under its target fails the check of the same name
function automatic void miss_figure(string name, real value, real target);
  /*verilator no_inline_task*/
  if (!figure(name, value, ">=", target)) begin
    check_failed(name, $sformatf("%0.1f under the target of %0.1f", value, target));
  end
endfunction

task automatic misses_run();
  /*verilator no_inline_task*/
  int window_cycles;
  int lines[CLUSTERS];
  longint total_lines;
  longint start;
  longint window_open;
  longint window;
  real in_flight;
  real memory_bytes;
  real core_bytes;
  phase = "misses";
  if (!$value$plusargs("miss_window=%d", window_cycles)) window_cycles = MISS_WINDOW;
  random_setup(1'b0);
  mem_latency(MISS_READ_LATENCY, 96, 0);
  wait_all_idle();
  miss_region_bytes = 0;
  foreach (lines[c]) lines[c] = 0;
  start = cycle;
  window_open = 0;

  // Streams
  while (cycle - start < longint'(MISS_RAMP + window_cycles)) begin
    if (!miss_window && (cycle - start >= MISS_RAMP)) begin
      miss_window_clear();
      miss_window = 1'b1;
      window_open = cycle;
    end
    for (int c = 0; c < CLUSTERS; c++) begin
      while (core_queued(
          c
      ) < MISS_QUEUE) begin
        addr_t line;
        line = miss_line(c, lines[c]);
        void'(core_load(c, lines[c] % 64, line, MTYPE_AGENT));
        void'(core_load(c, lines[c] % 64, line + 64, MTYPE_AGENT));
        lines[c]++;
      end
    end
    @(posedge clk);
  end
  miss_window = 1'b0;
  window = cycle - window_open;
  wait_all_idle();
  total_lines = 0;
  foreach (lines[c]) total_lines += lines[c];
  $display("[%0d] misses: %0d line reads in %0d cycles, window %0d to %0d", cycle, total_lines,
           cycle - start, window_open, window_open + window);

  // Figures of each slice, each its own check
  for (int p = 0; p < PORTS; p++) begin
    in_flight = real'(miss_open_sum[p]) / real'(window);
    memory_bytes = 64.0 * real'(miss_r_beats[p]) / real'(window);
    core_bytes = real'(miss_core_bytes[p]) / real'(window);
    $display(
        "MISSES slice %0d: %0.1f reads in flight on average, %0.1f bytes a cycle at the memory port, %0.1f at the cluster ports, %0.2f lines a cycle",
        p, in_flight, memory_bytes, core_bytes, memory_bytes / 128.0);
    miss_figure($sformatf("misses.reads_in_flight.slice%0d", p), in_flight, MISS_IN_FLIGHT_TARGET);
    miss_figure($sformatf("misses.memory_bytes_per_cycle.slice%0d", p), memory_bytes,
                MISS_BYTES_TARGET);
    miss_figure($sformatf("misses.cluster_bytes_per_cycle.slice%0d", p), core_bytes,
                MISS_BYTES_TARGET);
  end

  // Every line read must have been fetched exactly once
  if (miss_region_bytes != 128 * total_lines) begin
    check_failed("misses.fetched_once", $sformatf(
                 "%0d bytes read from memory for %0d line reads, so not every read missed once",
                 miss_region_bytes,
                 total_lines
                 ));
  end
  mem_latency(192, 96, 8);
endtask

// =============================================================================
// Response stall
// =============================================================================

function automatic addr_t stall_line(int c, int kind, int k);
  /*verilator no_inline_task*/
  return STALL_BASE + addr_t'(c) * (4 * STALL_KIND_SPAN + 40'h1_0000) +
      addr_t'(kind) * STALL_KIND_SPAN + (addr_t'(k) << ((kind == KIND_BLOCK) ? 8 : 7));
endfunction

function automatic int stall_kind(addr_t a);
  /*verilator no_inline_task*/
  return int'((a - STALL_BASE) % (4 * STALL_KIND_SPAN + 40'h1_0000) / STALL_KIND_SPAN);
endfunction

function automatic int shared_fetched();
  /*verilator no_inline_task*/
  int fetched;
  fetched = 0;
  for (int k = 0; k < STALL_SHARED_LINES; k++) begin
    if (stall_fetched.exists(stall_line(STALLED, KIND_SHARED, k) >> 7)) fetched++;
  end
  return fetched;
endfunction

// Hits cycle through lines of the L2 that are twice the L1's size, so they
// keep missing in the L1. Misses take fresh lines.
function automatic void stall_traffic();
  /*verilator no_inline_task*/
  int k;
  for (int c = 0; c < CLUSTERS; c++) begin
    if (core_queued(c) >= STALL_QUEUE) continue;
    if ((c == STALLED) && stall_paused) continue;
    k = stall_next_miss[c];
    void'(core_load(c, k % 48, stall_line(c, KIND_MISS, k), MTYPE_AGENT));
    stall_next_miss[c]++;
    if (c == STALLED) continue;
    k = stall_next_hit[c];
    void'(core_load(c, 48 + k % 8, stall_line(c, KIND_HIT, k % STALL_HIT_LINES), MTYPE_AGENT));
    stall_next_hit[c]++;
  end
endfunction

task automatic stall_cycles(int cycles);
  /*verilator no_inline_task*/
  repeat (cycles) begin
    stall_traffic();
    @(posedge clk);
  end
endtask

task automatic stall_window(int cycles, output longint loads);
  /*verilator no_inline_task*/
  miss_window_clear();
  miss_window = 1'b1;
  stall_cycles(cycles);
  miss_window = 1'b0;
  loads = stall_own_loads;
endtask

// One cluster, with its back end, stops taking responses while the others
// run hits and misses on their own lines, then read and write lines on
// which the held cluster has reads outstanding
task automatic stall_run();
  /*verilator no_inline_task*/
  int window_cycles;
  int shared_uids[CLUSTERS][$];
  int held_uids[$];
  int block_uids[$];
  longint free_loads;
  longint held_loads;
  longint stall_start;
  longint released;
  longint recovered;
  int open_shared;
  int fetched;
  longint settle_start;
  real share;
  phase = "stall set-up";
  if (!$value$plusargs("stall_window=%d", window_cycles)) window_cycles = STALL_WINDOW;
  random_setup(1'b0);
  fork
    request_age_watch();
  join_none

  // Hit lines, read once by the cluster after their owner
  for (int k = 0; k < STALL_HIT_LINES; k++) begin
    for (int c = 0; c < CLUSTERS; c++) begin
      if (c == STALLED) continue;
      void'(core_load((c % (CLUSTERS - 1)) + 1, k % 32, stall_line(c, KIND_HIT, k), MTYPE_AGENT));
    end
    if (k % 64 == 63) wait_all_idle();
  end
  wait_all_idle();
  foreach (stall_next_miss[c]) begin
    stall_next_miss[c] = 0;
    stall_next_hit[c]  = 0;
  end

  // Traffic without a stall
  phase = "stall free window";
  stall_cycles(STALL_RAMP);
  stall_window(window_cycles, free_loads);

  // The held cluster drains its own stream, so that its reads of the lines
  // the others will share find response room at the slices
  phase = "stall held window";
  stall_paused = 1'b1;
  while (!core_idle(STALLED)) stall_cycles(1);
  stall_start = cycle;
  for (int k = 0; k < STALL_SHARED_LINES; k++) begin
    held_uids.push_back(core_load(STALLED, 56 + k, stall_line(STALLED, KIND_SHARED, k), MTYPE_AGENT
                        ));
  end
  hold_responses(STALLED, 1'b1);
  stall_held_taken = 0;

  // Its back end and its own stream take the same response room, so they
  // start once the shared lines have been fetched
  settle_start = cycle;
  while ((shared_fetched() < STALL_SHARED_LINES) && (cycle - settle_start < STALL_SETTLE / 2)) begin
    stall_cycles(1);
  end
  for (int k = 0; k < STALL_BLOCKS; k++) begin
    block_uids.push_back(zb_read(STALLED, 3, stall_line(STALLED, KIND_BLOCK, k)));
  end
  stall_paused = 1'b0;
  stall_cycles(STALL_SETTLE - int'(cycle - settle_start));

  // The case needs the held cluster's reads at the slice before the others'
  fetched = shared_fetched();
  $display(
      "[%0d] stall: %0d of %0d shared lines fetched for cluster %0d before the other clusters' requests",
      cycle, fetched, STALL_SHARED_LINES, STALLED);
  if (fetched < STALL_SHARED_LINES) begin
    check_fail($sformatf(
               "%0d shared lines were not fetched for the held cluster before the others' requests",
               STALL_SHARED_LINES - fetched
               ));
  end

  // Reads and store-releases of the shared lines from every other cluster
  for (int c = 0; c < CLUSTERS; c++) begin
    addr_t line;
    if (c == STALLED) continue;
    line = stall_line(STALLED, KIND_SHARED, c % STALL_SHARED_LINES);
    shared_uids[c].push_back(core_load(c, 63, line, MTYPE_AGENT));
    line = stall_line(STALLED, KIND_SHARED, (c + 3) % STALL_SHARED_LINES);
    shared_uids[c].push_back(
        core_store_word(
        c, 62, line + addr_t'(8 * c), {$urandom, $urandom}, 8, MTYPE_AGENT, SCOPE_AGENT, 2));
  end
  stall_window(window_cycles, held_loads);
  open_shared = 0;
  for (int c = 0; c < CLUSTERS; c++) begin
    foreach (shared_uids[c][i]) if (!core_done(c, shared_uids[c][i])) open_shared++;
  end

  // Release, then every shared request must complete
  phase = "stall release";
  hold_responses(STALLED, 1'b0);
  released = cycle;
  $display(
      "[%0d] stall: cluster %0d held for %0d cycles, %0d responses taken meanwhile, %0d of %0d shared requests open at the release",
      cycle, STALLED, released - stall_start, stall_held_taken, open_shared, 2 * (CLUSTERS - 1));
  recovered = -1;
  while ((recovered < 0) && (cycle - released < STALL_RECOVERY)) begin
    bit open;
    open = 1'b0;
    for (int c = 0; c < CLUSTERS; c++) begin
      foreach (shared_uids[c][i]) if (!core_done(c, shared_uids[c][i])) open = 1'b1;
    end
    foreach (held_uids[i]) if (!core_done(STALLED, held_uids[i])) open = 1'b1;
    foreach (block_uids[i]) if (!zb_done(STALLED, block_uids[i])) open = 1'b1;
    if (!open) recovered = cycle - released;
    @(posedge clk);
  end
  if (recovered < 0) begin
    check_fail($sformatf(
               "shared or held requests still open %0d cycles after the release", STALL_RECOVERY));
  end else begin
    $display("[%0d] stall: every shared and held request completed %0d cycles after the release",
             cycle, recovered);
  end
  foreach (block_uids[i]) begin
    if (zb_done(STALLED, block_uids[i]) && zb_error(STALLED, block_uids[i])) begin
      check_fail($sformatf("back-end read %0d of the held cluster failed", block_uids[i]));
    end
  end
  wait_all_idle();

  // Throughput of the other clusters on their own lines
  share = real'(held_loads) / real'((free_loads > 0) ? free_loads : 1);
  $display(
      "STALL own-line loads of the other clusters: %0d in %0d cycles without a stall (%0.3f a cycle), %0d in %0d cycles with cluster %0d held (%0.3f a cycle)",
      free_loads, window_cycles, real'(free_loads) / real'(window_cycles), held_loads,
      window_cycles, STALLED, real'(held_loads) / real'(window_cycles));
  if (!figure("stall.throughput_share", share, ">=", STALL_THROUGHPUT_SHARE)) begin
    check_fail(
        $sformatf(
        "other clusters kept %0.3f of their throughput while cluster %0d was held", share, STALLED
        ));
  end
  if (free_loads < longint'(window_cycles / 4)) begin
    check_fail($sformatf("only %0d loads in the window without a stall", free_loads));
  end
endtask

// =============================================================================
// Fill order
// =============================================================================

function automatic addr_t fill_order_line(int slice, int k);
  /*verilator no_inline_task*/
  return line_in_slice(FILL_ORDER_BASE, slice, k);
endfunction

// Lines of one slice brought into the L2 by another cluster, to be read by
// the held cluster so that its response room at that slice fills up
task automatic warm_lines(int c, int slice, int first, output addr_t lines[$]);
  /*verilator no_inline_task*/
  lines.delete();
  for (int k = 0; k < FILL_ORDER_HITS; k++) begin
    lines.push_back(fill_order_line(slice, first + k));
    void'(core_load(c, k % 32, lines[k], MTYPE_AGENT));
  end
  wait_all_idle();
endtask

task automatic fill_room(int c, addr_t lines[$]);
  /*verilator no_inline_task*/
  foreach (lines[k]) void'(core_load(c, 8 + k % 32, lines[k], MTYPE_AGENT));
endtask

// A wavefront loads a missing line and then stores to it while its response
// port is held. The load must return the line before the store.
task automatic fill_order_load_store(int round);
  /*verilator no_inline_task*/
  int c;
  int slice;
  addr_t line;
  addr_t hits[$];
  chunk_t old_line;
  chunk_t data;
  mask_t mask;
  chunk_t seen;
  int uid;
  int store_uid;
  int bad;
  string outcome;
  c = round % CLUSTERS;
  slice = round % PORTS;
  line = fill_order_line(slice, 1000 + round);
  warm_lines((c + 1) % CLUSTERS, slice, 64 * round, hits);

  old_line = mem_chunk(line);
  data = random_chunk();
  mask = (round % 2) ? mask_t'('1) : mask_t'({$urandom, $urandom});
  hold_responses(c, 1'b1);
  uid = core_load(c, FILL_ORDER_WAVE, line, MTYPE_AGENT);
  wait_cycles(round % 3);
  store_uid = core_store(c, FILL_ORDER_WAVE, line, mask, data, MTYPE_AGENT);
  fill_room(c, hits);
  wait_cycles(FILL_ORDER_HOLD);

  // A store still queued in the driver would leave the case empty
  if (!core_done(c, store_uid)) begin
    check_fail($sformatf(
               "cluster %0d: store to %010h not accepted while the responses were held", c, line));
  end
  hold_responses(c, 1'b0);
  core_wait(c, uid);

  seen = core_chunk(c, uid);
  bad  = 0;
  for (int i = 0; i < 64; i++) if (seen[8*i+:8] != old_line[8*i+:8]) bad++;
  if (core_err(c, uid)) bad = 64;
  outcome = "the line before the store";
  if (bad != 0) outcome = $sformatf("%0d bytes not before the store", bad);
  $display("FILL_ORDER load then store, cluster %0d slice %0d: load returned %s", c, slice,
           outcome);
  if (bad != 0) begin
    check_fail(
        $sformatf(
        "cluster %0d: load of %010h returned %0d bytes of a later state of the line", c, line, bad
        ));
  end

  // The store is then seen by the same wavefront
  uid = core_load(c, FILL_ORDER_WAVE, line, MTYPE_AGENT);
  core_wait(c, uid);
  wait_all_idle();
endtask

// Two clusters read a missing line, the second with its response port held,
// then a third writes it. Each read must return a value the model allows.
task automatic fill_order_read_read_write(int round);
  /*verilator no_inline_task*/
  int first;
  int second;
  int writer;
  int slice;
  addr_t line;
  addr_t word;
  addr_t hits[$];
  logic [63:0] value;
  logic [63:0] old_value;
  int uid_first;
  int uid_second;
  int uid_write;
  string first_saw;
  string second_saw;
  string acknowledged;
  first  = round % CLUSTERS;
  second = (round + 1) % CLUSTERS;
  writer = (round + 2) % CLUSTERS;
  slice  = (round + 1) % PORTS;
  line   = fill_order_line(slice, 2000 + round);
  word   = line + addr_t'(8 * (round % 8));
  warm_lines((round + 3) % CLUSTERS, slice, 64 * round + 32, hits);

  for (int i = 0; i < 8; i++) old_value[8*i+:8] = mem_read(word + addr_t'(i));
  value = {$urandom, $urandom};
  hold_responses(second, 1'b1);
  uid_first  = core_load(first, 5, line, MTYPE_AGENT);
  uid_second = core_load(second, 5, line, MTYPE_AGENT);
  wait_cycles(12 + round % 4);
  fill_room(second, hits);
  wait_cycles(20);
  uid_write = core_store_word(writer, 5, word, value, 8, MTYPE_AGENT, SCOPE_AGENT, 2);
  wait_cycles(FILL_ORDER_HOLD);
  acknowledged = core_done(writer, uid_write) ? "during" : "after";
  hold_responses(second, 1'b0);
  core_wait(first, uid_first);
  core_wait(second, uid_second);
  core_wait(writer, uid_write);
  first_saw  = (core_word(first, uid_first, word, 8) == value) ? "written" : "old";
  second_saw = (core_word(second, uid_second, word, 8) == value) ? "written" : "old";
  $display(
      "FILL_ORDER read, read, write on slice %0d: cluster %0d read the %s value, held cluster %0d the %s value, write acknowledged %s the hold",
      slice, first, first_saw, second, second_saw, acknowledged);
  if ((core_word(
          first, uid_first, word, 8
      ) != old_value) && (core_word(
          first, uid_first, word, 8
      ) != value)) begin
    check_fail($sformatf(
               "cluster %0d read %016h at %010h, neither the old nor the written value",
               first,
               core_word(
                   first, uid_first, word, 8
               ),
               word
               ));
  end
  wait_all_idle();
endtask

task automatic fill_order_run();
  /*verilator no_inline_task*/
  int rounds;
  phase = "fill order";
  if (!$value$plusargs("fill_rounds=%d", rounds)) rounds = 8;
  random_setup(1'b0);
  mem_latency(MISS_READ_LATENCY, 96, 0);
  fork
    request_age_watch();
  join_none
  for (int round = 0; round < rounds; round++) begin
    fill_order_load_store(round);
    fill_order_read_read_write(round);
  end
  mem_latency(192, 96, 8);
endtask
