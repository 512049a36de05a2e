// =============================================================================
// tb_top_access.svh
// Cluster and back-end calls by index
// =============================================================================

`define THB_CORE(C, CALL)                 \
  case (C)                                \
    0: g_cluster[0].u_core.CALL;          \
    1: g_cluster[1].u_core.CALL;          \
    2: g_cluster[2].u_core.CALL;          \
    3: g_cluster[3].u_core.CALL;          \
    4: g_cluster[4].u_core.CALL;          \
    5: g_cluster[5].u_core.CALL;          \
    6: g_cluster[6].u_core.CALL;          \
    default: g_cluster[7].u_core.CALL;    \
  endcase

`define THB_CORE_GET(C, LHS, CALL)             \
  case (C)                                     \
    0: LHS = g_cluster[0].u_core.CALL;         \
    1: LHS = g_cluster[1].u_core.CALL;         \
    2: LHS = g_cluster[2].u_core.CALL;         \
    3: LHS = g_cluster[3].u_core.CALL;         \
    4: LHS = g_cluster[4].u_core.CALL;         \
    5: LHS = g_cluster[5].u_core.CALL;         \
    6: LHS = g_cluster[6].u_core.CALL;         \
    default: LHS = g_cluster[7].u_core.CALL;   \
  endcase

`define THB_ZB(C, CALL)                   \
  case (C)                                \
    0: g_cluster[0].u_zb.CALL;            \
    1: g_cluster[1].u_zb.CALL;            \
    2: g_cluster[2].u_zb.CALL;            \
    3: g_cluster[3].u_zb.CALL;            \
    4: g_cluster[4].u_zb.CALL;            \
    5: g_cluster[5].u_zb.CALL;            \
    6: g_cluster[6].u_zb.CALL;            \
    default: g_cluster[7].u_zb.CALL;      \
  endcase

`define THB_ZB_GET(C, LHS, CALL)               \
  case (C)                                     \
    0: LHS = g_cluster[0].u_zb.CALL;           \
    1: LHS = g_cluster[1].u_zb.CALL;           \
    2: LHS = g_cluster[2].u_zb.CALL;           \
    3: LHS = g_cluster[3].u_zb.CALL;           \
    4: LHS = g_cluster[4].u_zb.CALL;           \
    5: LHS = g_cluster[5].u_zb.CALL;           \
    6: LHS = g_cluster[6].u_zb.CALL;           \
    default: LHS = g_cluster[7].u_zb.CALL;     \
  endcase

// =============================================================================
// Cluster requests
// =============================================================================

function automatic int core_load(int c, int wave, addr_t addr, int mtype, int scope = SCOPE_AGENT,
                                 int sem = 0);
  /*verilator no_inline_task*/
  int uid;
  `THB_CORE_GET(c, uid, load(wave, addr, mtype, scope, sem))
  return uid;
endfunction

function automatic int core_store(int c, int wave, addr_t addr, mask_t mask, chunk_t data,
                                  int mtype, int scope = SCOPE_WG, int sem = 0);
  /*verilator no_inline_task*/
  int uid;
  `THB_CORE_GET(c, uid, store(wave, addr, mask, data, mtype, scope, sem))
  return uid;
endfunction

function automatic int core_store_word(int c, int wave, addr_t addr, logic [63:0] value, int bytes,
                                       int mtype, int scope = SCOPE_WG, int sem = 0);
  /*verilator no_inline_task*/
  int uid;
  `THB_CORE_GET(c, uid, store_word(wave, addr, value, bytes, mtype, scope, sem))
  return uid;
endfunction

function automatic int core_atomic(int c, int wave, addr_t addr, int amo_op, int amo_size,
                                   logic [63:0] operand, logic [63:0] cmp, int mtype,
                                   int scope = SCOPE_AGENT, int sem = 0);
  /*verilator no_inline_task*/
  int uid;
  `THB_CORE_GET(c, uid, atomic(wave, addr, amo_op, amo_size, operand, cmp, mtype, scope, sem))
  return uid;
endfunction

function automatic int core_fence(int c, int wave, int scope, int sem);
  /*verilator no_inline_task*/
  int uid;
  `THB_CORE_GET(c, uid, fence(wave, scope, sem))
  return uid;
endfunction

task automatic core_wait(int c, int uid);
  /*verilator no_inline_task*/
  `THB_CORE(c, wait_done(uid))
endtask

function automatic logic [63:0] core_word(int c, int uid, addr_t addr, int bytes);
  /*verilator no_inline_task*/
  logic [63:0] value;
  `THB_CORE_GET(c, value, word_of(uid, addr, bytes))
  return value;
endfunction

function automatic chunk_t core_chunk(int c, int uid);
  /*verilator no_inline_task*/
  chunk_t data;
  `THB_CORE_GET(c, data, result_data[uid])
  return data;
endfunction

function automatic bit core_err(int c, int uid);
  /*verilator no_inline_task*/
  bit err;
  `THB_CORE_GET(c, err, result_err[uid])
  return err;
endfunction

function automatic longint core_latency(int c, int uid);
  /*verilator no_inline_task*/
  longint latency;
  `THB_CORE_GET(c, latency, result_latency[uid])
  return latency;
endfunction

function automatic bit core_idle(int c);
  /*verilator no_inline_task*/
  bit idle;
  `THB_CORE_GET(c, idle, idle())
  return idle;
endfunction

function automatic int core_queued(int c);
  /*verilator no_inline_task*/
  int size;
  `THB_CORE_GET(c, size, queue.size())
  return size;
endfunction

function automatic longint core_bytes(int c);
  /*verilator no_inline_task*/
  longint bytes;
  `THB_CORE_GET(c, bytes, response_bytes)
  return bytes;
endfunction

function automatic void core_knobs(int c, int idle_pct, int rsp_ready_pct);
  /*verilator no_inline_task*/
  `THB_CORE(c, idle_pct = idle_pct)
  `THB_CORE(c, rsp_ready_pct = rsp_ready_pct)
endfunction

// =============================================================================
// Back-end requests
// =============================================================================

function automatic int zb_read(int c, int size, addr_t addr);
  /*verilator no_inline_task*/
  int uid;
  `THB_ZB_GET(c, uid, read(size, addr))
  return uid;
endfunction

function automatic int zb_write(int c, int size, addr_t addr, block_t data, block_mask_t strb);
  /*verilator no_inline_task*/
  int uid;
  `THB_ZB_GET(c, uid, write(size, addr, data, strb))
  return uid;
endfunction

function automatic bit zb_done(int c, int uid);
  /*verilator no_inline_task*/
  bit done;
  `THB_ZB_GET(c, done, result_done.exists(uid))
  return done;
endfunction

task automatic zb_wait(int c, int uid);
  /*verilator no_inline_task*/
  `THB_ZB(c, wait_done(uid))
endtask

function automatic bit zb_idle(int c);
  /*verilator no_inline_task*/
  bit idle;
  `THB_ZB_GET(c, idle, idle())
  return idle;
endfunction

function automatic int zb_queued(int c);
  /*verilator no_inline_task*/
  int size;
  `THB_ZB_GET(c, size, queue.size())
  return size;
endfunction

function automatic void zb_knobs(int c, int idle_pct, int w_idle_pct, int rsp_ready_pct);
  /*verilator no_inline_task*/
  `THB_ZB(c, idle_pct = idle_pct)
  `THB_ZB(c, w_idle_pct = w_idle_pct)
  `THB_ZB(c, rsp_ready_pct = rsp_ready_pct)
endfunction

// =============================================================================
// Waiting
// =============================================================================

task automatic wait_all_idle();
  /*verilator no_inline_task*/
  bit busy;
  busy = 1'b1;
  while (busy) begin
    @(posedge clk);
    busy = 1'b0;
    for (int c = 0; c < CLUSTERS; c++) if (!core_idle(c) || !zb_idle(c)) busy = 1'b1;
  end
endtask

task automatic wait_cycles(int n);
  /*verilator no_inline_task*/
  repeat (n) @(posedge clk);
endtask

// Release and acquire on every cluster, so every store is at the L2
task automatic settle(int scope);
  /*verilator no_inline_task*/
  int uid[CLUSTERS];
  wait_all_idle();
  for (int c = 0; c < CLUSTERS; c++) uid[c] = core_fence(c, 0, scope, 3);
  for (int c = 0; c < CLUSTERS; c++) core_wait(c, uid[c]);
endtask
