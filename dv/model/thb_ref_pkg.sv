// =============================================================================
// thb_ref_pkg.sv
// Transaction-level reference model of the block
// =============================================================================
//
// Readings chosen where the interface datasheet leaves a question open:
//
// 1. Core stores of one cluster to one byte (plain and release, cached or
//    uncached) enter the coherence order in the order the cluster accepted
//    them, and a store is ordered before a later atomic of its own wavefront.
// 2. The table of lower bounds is completed by what the release and acquire
//    actions imply at the point of coherence. A load of a wavefront accepted
//    after its agent or system acquire responded returns no value older than
//    a cluster or back-end write that was acknowledged before the acquire was
//    accepted. A back-end read returns no value older than a write that was
//    acknowledged before the read was accepted. Host writes count here only
//    through the memory rules.
// 3. An acquire orders only the reads of its own wavefront that had responded
//    before the acquire was accepted, and the read of a load-acquire or of an
//    atomic with acquire.
// 4. "Own read" binds a later load only when the earlier load had responded
//    before the later one was accepted.
// 5. The upper bound of an uncached load, and of a system-scope load of a
//    system-coherent byte, covers the younger writes of its own cluster.
// 6. An atomic is ordered after the earlier stores of its own wavefront and
//    after every write acknowledged before the atomic was accepted.
//

package thb_ref_pkg;

  // ===========================================================================
  // Types and constants
  // ===========================================================================

  typedef logic [39:0] addr_t;
  typedef logic [511:0] chunk_t;
  typedef logic [63:0] mask_t;
  typedef logic [2047:0] block_t;
  typedef logic [255:0] block_mask_t;

  localparam longint NEVER = 64'sh3fff_ffff_ffff_ffff;
  localparam int CLUSTERS = 8;
  localparam int WAVES = 64;
  localparam int WAVE_KEYS = CLUSTERS * WAVES;
  localparam int CHAIN_DEPTH = 16;
  localparam int ACQUIRES_KEPT = 4;
  localparam int COMPACT_EVERY = 1024;
  localparam int LONG_HISTORY = 8;

  localparam int OP_LOAD = 0;
  localparam int OP_STORE = 1;
  localparam int OP_ATOMIC = 2;
  localparam int OP_FENCE = 3;

  localparam int SCOPE_WG = 0;
  localparam int SCOPE_AGENT = 1;
  localparam int SCOPE_SYSTEM = 2;

  localparam int MTYPE_AGENT = 0;
  localparam int MTYPE_SYSTEM = 1;
  localparam int MTYPE_UNCACHED = 2;

  localparam int AMO_ADD = 0;
  localparam int AMO_AND = 1;
  localparam int AMO_OR = 2;
  localparam int AMO_XOR = 3;
  localparam int AMO_SMIN = 4;
  localparam int AMO_SMAX = 5;
  localparam int AMO_UMIN = 6;
  localparam int AMO_UMAX = 7;
  localparam int AMO_SWAP = 8;
  localparam int AMO_CAS = 9;

  typedef enum int {
    W_INITIAL,
    W_STORE,
    W_STORE_REL,
    W_ATOMIC,
    W_ZB,
    W_HOST,
    W_CANCELLED
  } write_kind_e;

  typedef enum int {
    R_LOAD,
    R_STORE,
    R_ATOMIC,
    R_FENCE,
    R_ZB_READ,
    R_ZB_WRITE
  } req_kind_e;

  // One write, shared by every byte it covers
  typedef struct {
    write_kind_e kind;
    int          cluster;
    int          wave;
    int          uid;
    bit          releases;
    longint      t_acc;
    longint      t_vis;
    longint      t_mem;
    longint      t_rel_prior;
  } write_t;

  // One byte of one write in a byte's history
  typedef struct {
    int         wid;
    logic [7:0] value;
    int         pred;
    int         succ;
  } entry_t;

  typedef struct {
    int          uid;
    req_kind_e   kind;
    int          cluster;
    int          wave;
    int          scope;
    int          sem;
    int          mtype;
    addr_t       addr;
    mask_t       mask;
    chunk_t      wdata;
    int          amo_op;
    int          amo_size;
    logic [63:0] amo_cmp;
    int          zb_size;
    longint      t_acc;
    longint      t_rsp;
    bit          err;
    block_t      data;
    bit          expect_err;
    bit          may_err;
    int          wid;
    int          amo_entry[8];
    longint      rel_prior;
  } req_t;

  typedef struct {
    int     cluster;
    longint t_acc;
    longint t_rsp;
    int     scope;
  } release_t;

  typedef struct {
    longint t_acc;
    longint t_rsp;
    int     scope;
  } acquire_t;

  typedef struct {
    int     cluster;
    longint t_rel;
    longint t_obs;
    int     uid;
  } observe_t;

  typedef struct {
    int           cluster;
    longint       t_rel;
    longint from;
  } bound_t;

  typedef struct {
    int     wid_last;
    longint t_last;
    int     wid_prev;
    longint t_prev;
  } read_t;

  typedef struct {
    bit     enable;
    int     format;
    addr_t  base;
    longint blocks;
  } surface_t;

  // ===========================================================================
  // Pure functions
  // ===========================================================================

  // Time stamp shared by every caller, whatever its module's time unit
  function automatic longint stamp();
    return longint'($time);
  endfunction

  // Contents of a memory byte never written, as the memory model defines it
  function automatic logic [7:0] pattern_byte(addr_t addr);
    logic [31:0] mix;
    mix = addr[31:0] * 32'h9E37_79B1 ^ {24'd0, addr[39:32]};
    return mix[23:16] ^ mix[7:0];
  endfunction

  function automatic logic [1:0] slice_of(addr_t addr);
    logic [1:0] slice;
    slice = addr[9:8];
    for (int pair = 10; pair < 40; pair += 2) slice ^= addr[pair+:2];
    return slice;
  endfunction

  // New value of an atomic, modulo its size
  function automatic logic [63:0] amo_apply(int op, int size, logic [63:0] old,
                                            logic [63:0] operand, logic [63:0] cmp);
    logic [63:0] result;
    logic [63:0] keep;
    longint signed_old;
    longint signed_operand;
    keep = (size == 1) ? 64'hFFFF_FFFF_FFFF_FFFF : 64'h0000_0000_FFFF_FFFF;
    old &= keep;
    operand &= keep;
    cmp &= keep;
    if (size == 1) begin
      signed_old = longint'(old);
      signed_operand = longint'(operand);
    end else begin
      signed_old = longint'(int'(old[31:0]));
      signed_operand = longint'(int'(operand[31:0]));
    end
    case (op)
      AMO_ADD:  result = old + operand;
      AMO_AND:  result = old & operand;
      AMO_OR:   result = old | operand;
      AMO_XOR:  result = old ^ operand;
      AMO_SMIN: result = (signed_operand < signed_old) ? operand : old;
      AMO_SMAX: result = (signed_operand > signed_old) ? operand : old;
      AMO_UMIN: result = (operand < old) ? operand : old;
      AMO_UMAX: result = (operand > old) ? operand : old;
      AMO_SWAP: result = operand;
      AMO_CAS:  result = (old == cmp) ? operand : old;
      default:  result = old;
    endcase
    return result & keep;
  endfunction

  function automatic bit is_acquire(req_t r);
    int sem;
    sem = ((r.kind == R_FENCE) && (r.sem == 0)) ? 3 : r.sem;
    if (r.scope == SCOPE_WG) return 1'b0;
    case (r.kind)
      R_LOAD, R_ATOMIC, R_FENCE: return (sem == 1) || (sem == 3);
      default: return 1'b0;
    endcase
  endfunction

  function automatic bit is_release(req_t r);
    int sem;
    sem = ((r.kind == R_FENCE) && (r.sem == 0)) ? 3 : r.sem;
    if (r.scope == SCOPE_WG) return 1'b0;
    case (r.kind)
      R_STORE, R_ATOMIC, R_FENCE: return (sem == 2) || (sem == 3);
      default: return 1'b0;
    endcase
  endfunction

  // Requests after which the wavefront issues nothing until the response
  function automatic bit blocks_wave(int op, int sem);
    case (op)
      OP_LOAD:   return (sem == 1) || (sem == 3);
      OP_STORE:  return (sem == 2) || (sem == 3);
      OP_ATOMIC: return sem != 0;
      default:   return 1'b1;
    endcase
  endfunction

  function automatic bit has_response(int op, int sem);
    return (op != OP_STORE) || (sem == 2) || (sem == 3);
  endfunction

  function automatic int zb_bytes(int size);
    case (size)
      0: return 32;
      1: return 64;
      2: return 128;
      default: return 256;
    endcase
  endfunction

  // Fenced store buffering: each side stores its own flag, fences and loads
  // the other flag. Both loads reading the old value is forbidden when both
  // fences release and acquire at agent or system scope, because each store is
  // performed before its fence responds and each load reads after it.
  function automatic bit sb_allowed(int scope0, int sem0, int scope1, int sem1, bit old0, bit old1);
    bit full_fence0;
    bit full_fence1;
    full_fence0 = (scope0 != SCOPE_WG) && ((sem0 == 0) || (sem0 == 3));
    full_fence1 = (scope1 != SCOPE_WG) && ((sem1 == 0) || (sem1 == 3));
    return !(full_fence0 && full_fence1 && old0 && old1);
  endfunction

  // ===========================================================================
  // Model
  // ===========================================================================

  class thb_ref_model;

    // Writes and per-byte histories
    write_t         writes             [        $];
    entry_t         hist               [   addr_t] [$];
    logic     [7:0] init_value         [   addr_t];
    bit             chunk_known        [   addr_t];
    int             live_from          [   addr_t];
    bit             long_bytes         [   addr_t];
    logic   [255:0] pruned_values      [   addr_t];
    int             chunk_mtype        [   addr_t];
    int             open_vis           [ CLUSTERS] [$];
    int             open_mem           [ CLUSTERS] [$];

    // Requests
    req_t           open[int];
    req_t           done_q             [        $];
    longint         atomic_open[int];
    int             next_uid;

    // Ordering state
    release_t       releases           [ CLUSTERS] [$];
    longint         release_floor      [ CLUSTERS];
    acquire_t       acquires           [WAVE_KEYS] [$];
    acquire_t       sys_acquires       [WAVE_KEYS] [$];
    observe_t       observed           [WAVE_KEYS] [$];
    bound_t         mp_bounds          [WAVE_KEYS] [$];
    read_t          own_read[longint];
    surface_t       surfaces           [       16];
    bit             tainted            [   addr_t];
    bit             tainted_sets       [      int];
    bit             tainted_slices     [      int];
    bit             lost_sectors       [   addr_t];
    longint         wfail_from         [      int];
    longint         wfail_until        [      int];
    int             wfail_next;

    // Results
    int             cover_hits[string];
    int             verdict[int];
    string          errors             [        $];
    int             error_count;
    bit             hold_errors = 1'b0;
    string          held_errors        [        $];
    int             checks_done;
    int             bytes_checked;
    int             mp_bounds_used;
    string          last_case;
    longint         latest;
    int             entries_pruned;
    bit             prune = 1'b1;
    addr_t          trace_addr = '1;

    function new();
      reset(0);
    endfunction

    // -------------------------------------------------------------------------
    // Setup and reset
    // -------------------------------------------------------------------------

    // A reset of the block drops every open request and all ordering state.
    // Memory is read again at the next touch of every chunk.
    function void reset(longint now);
      write_t initial_write;
      writes.delete();
      hist.delete();
      init_value.delete();
      chunk_known.delete();
      live_from.delete();
      long_bytes.delete();
      pruned_values.delete();
      chunk_mtype.delete();
      open.delete();
      done_q.delete();
      atomic_open.delete();
      own_read.delete();
      tainted.delete();
      tainted_sets.delete();
      tainted_slices.delete();
      lost_sectors.delete();
      wfail_from.delete();
      wfail_until.delete();
      for (int c = 0; c < CLUSTERS; c++) begin
        open_vis[c].delete();
        open_mem[c].delete();
        releases[c].delete();
        release_floor[c] = -1;
      end
      for (int k = 0; k < WAVE_KEYS; k++) begin
        acquires[k].delete();
        sys_acquires[k].delete();
        observed[k].delete();
        mp_bounds[k].delete();
      end
      initial_write.kind = W_INITIAL;
      initial_write.cluster = -1;
      initial_write.wave = -1;
      initial_write.uid = -1;
      initial_write.releases = 1'b0;
      initial_write.t_acc = -1;
      initial_write.t_vis = -1;
      initial_write.t_mem = -1;
      initial_write.t_rel_prior = -1;
      writes.push_back(initial_write);
    endfunction

    function void hit(string name);
      if (cover_hits.exists(name)) cover_hits[name]++;
      else cover_hits[name] = 1;
    endfunction

    function int new_uid();
      next_uid++;
      return next_uid;
    endfunction

    function bit needs_chunk(addr_t addr);
      return !chunk_known.exists(addr >> 6);
    endfunction

    // Memory contents of a chunk at its first touch after reset
    function void touch_chunk(addr_t addr, chunk_t bytes);
      addr_t base;
      base = (addr >> 6) << 6;
      if (chunk_known.exists(base >> 6)) return;
      chunk_known[base>>6] = 1'b1;
      for (int i = 0; i < 64; i++) init_value[base+addr_t'(i)] = bytes[8*i+:8];
    endfunction

    function void set_surface(int index, logic [31:0] ctrl, addr_t base, int pitch, int height);
      surfaces[index].enable = ctrl[0] && (ctrl[5:4] != 2'd3);
      surfaces[index].format = ctrl[5:4];
      surfaces[index].base   = base;
      surfaces[index].blocks = longint'(pitch) * longint'(height);
    endfunction

    function bit managed(addr_t addr);
      for (int i = 0; i < 16; i++) begin
        if (surfaces[i].enable && (addr >= surfaces[i].base) &&
            (longint'(addr - surfaces[i].base) < surfaces[i].blocks * 256)) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Responses touching this line may carry an error
    function void taint_line(addr_t addr);
      tainted[addr>>7] = 1'b1;
    endfunction

    // A quarantined L2 set fails the misses of every line it holds, and a
    // slice quarantined whole fails all of its misses
    function void taint_set(addr_t addr);
      tainted_sets[{slice_of(addr), addr[18:10]}] = 1'b1;
    endfunction

    function void taint_slice(addr_t addr);
      tainted_slices[slice_of(addr)] = 1'b1;
    endfunction

    // A memory write that may fail after its retries, or time out, from the
    // time it is armed at memory until its entry is known to have retired. A
    // system barrier that counts it ends with an error, so a system release
    // whose time at the block overlaps it may complete with one (interface
    // datasheet, Errors).
    function int write_failure_armed(longint now);
      int id;
      id = wfail_next++;
      wfail_from[id]  = now;
      wfail_until[id] = NEVER;
      return id;
    endfunction

    function void write_failure_over(int id, longint now);
      if (wfail_until.exists(id)) wfail_until[id] = now;
    endfunction

    function bit release_may_fail(req_t r);
      if (!is_release(r) || (r.scope != SCOPE_SYSTEM)) return 1'b0;
      foreach (wfail_from[id]) begin
        if ((wfail_from[id] <= r.t_rsp) && (wfail_until[id] >= r.t_acc)) return 1'b1;
      end
      return 1'b0;
    endfunction

    // A sector of a dirty line that holds an uncorrectable word. A back-end
    // read of it must fail, and a cluster load of its line may, until a write
    // covers the whole sector (interface datasheet, Errors).
    function void lose_sector(addr_t addr);
      lost_sectors[addr>>5] = 1'b1;
    endfunction

    function bit lost_in(addr_t first, int bytes);
      for (addr_t a = first >> 5; a <= (first + addr_t'(bytes) - 1) >> 5; a++) begin
        if (lost_sectors.exists(a)) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Sectors written whole are good again
    function void rewrite_sectors(addr_t first, logic [255:0] enabled, int bytes);
      for (int k = 0; k < bytes; k += 32) begin
        if (enabled[k+:32] == '1) lost_sectors.delete((first + addr_t'(k)) >> 5);
      end
    endfunction

    function bit may_fail(addr_t addr);
      return tainted.exists(addr >> 7) || tainted_sets.exists({slice_of(addr), addr[18:10]}) ||
          tainted_slices.exists(slice_of(addr));
    endfunction

    // -------------------------------------------------------------------------
    // Histories
    // -------------------------------------------------------------------------

    function logic [7:0] initial_of(addr_t addr);
      return init_value.exists(addr) ? init_value[addr] : pattern_byte(addr);
    endfunction

    function void open_byte(addr_t addr);
      entry_t first;
      if (hist.exists(addr)) return;
      first.wid   = 0;
      first.value = 8'h00;
      first.pred  = -1;
      first.succ  = -1;
      hist[addr].push_back(first);
    endfunction

    function int first_live(addr_t addr);
      return live_from.exists(addr) ? live_from[addr] : 0;
    endfunction

    // A page has one memory type. Pruning depends on it, so a chunk already
    // pruned may not change type.
    function void note_mtype(addr_t addr, int mtype);
      addr_t chunk;
      chunk = addr >> 6;
      if (!chunk_mtype.exists(chunk)) chunk_mtype[chunk] = mtype;
      if (chunk_mtype[chunk] == mtype) return;
      chunk_mtype[chunk] = -1;
      for (int i = 0; i < 64; i++) begin
        if (first_live((chunk << 6) + addr_t'(i)) > 0) begin
          fail(-1, $sformatf("chunk %010h was pruned as memory type %0d and is now accessed as %0d",
                             chunk << 6, chunk_mtype[chunk], mtype));
          return;
        end
      end
    endfunction

    function logic [7:0] value_of(addr_t addr, int index);
      return (index == 0) ? initial_of(addr) : hist[addr][index].value;
    endfunction

    function int add_write(write_kind_e kind, int cluster, int wave, int uid, bit releases,
                           longint t_acc);
      write_t w;
      w.kind = kind;
      w.cluster = cluster;
      w.wave = wave;
      w.uid = uid;
      w.releases = releases;
      w.t_acc = t_acc;
      w.t_vis = NEVER;
      w.t_mem = NEVER;
      w.t_rel_prior = (cluster >= 0) ? release_before(cluster, t_acc) : -1;
      writes.push_back(w);
      if (cluster >= 0) begin
        open_vis[cluster].push_back(writes.size() - 1);
        open_mem[cluster].push_back(writes.size() - 1);
      end
      return writes.size() - 1;
    endfunction

    function int add_entry(addr_t addr, int wid, logic [7:0] value);
      entry_t e;
      open_byte(addr);
      e.wid   = wid;
      e.value = value;
      e.pred  = -1;
      e.succ  = -1;
      hist[addr].push_back(e);
      if (hist[addr].size() - first_live(addr) >= LONG_HISTORY) long_bytes[addr] = 1'b1;
      return hist[addr].size() - 1;
    endfunction

    function bit is_store(write_t w);
      return (w.kind == W_STORE) || (w.kind == W_STORE_REL);
    endfunction

    function bit is_cluster_write(write_t w);
      return is_store(w) || (w.kind == W_ATOMIC);
    endfunction

    function bit cluster_ordered(write_t x, write_t y);
      if ((x.cluster < 0) || (x.cluster != y.cluster) || (x.t_acc >= y.t_acc)) return 1'b0;
      if (is_store(x) && is_store(y)) return 1'b1;
      return is_store(x) && (y.kind == W_ATOMIC) && (x.wave == y.wave);
    endfunction

    // Entry x is certainly before entry y in the byte's coherence order
    function bit direct_order(write_t wx, write_t wy);
      if (wx.kind == W_INITIAL) return 1'b1;
      if (wy.kind == W_INITIAL) return 1'b0;
      if (wx.t_vis < wy.t_acc) return 1'b1;
      return cluster_ordered(wx, wy);
    endfunction

    // Entry x is certainly before entry y in the byte's coherence order. The
    // walk follows y back through the writes its atomics read, so it stays
    // linear in the chain depth; that nothing comes between an atomic and the
    // write it read is checked when the atomic itself is checked.
    function bit precedes(addr_t addr, int x, int y, int depth);
      write_t wx;
      int current;
      if (x == y) return 1'b0;
      wx = writes[hist[addr][x].wid];
      current = y;
      for (int step = 0; step <= depth; step++) begin
        if ((step > 0) && (current == x)) return 1'b1;
        if (direct_order(wx, writes[hist[addr][current].wid])) return 1'b1;
        current = hist[addr][current].pred;
        if (current < 0) return 1'b0;
      end
      return 1'b0;
    endfunction

    // Summary of a set of entries and the writes their atomics read, so that
    // "x precedes some member" costs the same for any size of set
    longint front_acc;
    longint front_store       [CLUSTERS];
    longint front_atomic[int];
    bit     front_chain[int];
    bit     front_any;

    function void build_front(addr_t addr, ref int members[$]);
      front_acc = -2;
      front_any = 1'b0;
      front_atomic.delete();
      front_chain.delete();
      foreach (front_store[c]) front_store[c] = -2;
      foreach (members[m]) begin
        int current;
        current = members[m];
        for (int step = 0; (step <= CHAIN_DEPTH) && (current >= 0); step++) begin
          write_t w;
          w = writes[hist[addr][current].wid];
          if (step > 0) front_chain[current] = 1'b1;
          if (w.kind != W_INITIAL) begin
            front_any = 1'b1;
            if (w.t_acc > front_acc) front_acc = w.t_acc;
            if (is_store(w) && (w.t_acc > front_store[w.cluster])) front_store[w.cluster] = w.t_acc;
            if (w.kind == W_ATOMIC) begin
              int key;
              key = w.cluster * WAVES + w.wave;
              if (!front_atomic.exists(key) || (w.t_acc > front_atomic[key]))
                front_atomic[key] = w.t_acc;
            end
          end
          current = hist[addr][current].pred;
        end
      end
    endfunction

    function bit below_front(addr_t addr, int x);
      write_t w;
      int key;
      w = writes[hist[addr][x].wid];
      if (front_chain.exists(x)) return 1'b1;
      if (w.kind == W_INITIAL) return front_any;
      if (w.t_vis < front_acc) return 1'b1;
      if (is_store(w) && (w.t_acc < front_store[w.cluster])) return 1'b1;
      key = w.cluster * WAVES + w.wave;
      if (is_store(
              w
          ) && (w.cluster >= 0) && front_atomic.exists(
              key
          ) && (w.t_acc < front_atomic[key]))
        return 1'b1;
      return 1'b0;
    endfunction

    function bit is_maximal(addr_t addr, int x);
      int members[$];
      for (int i = 0; i < hist[addr].size(); i++) begin
        if (writes[hist[addr][i].wid].kind != W_CANCELLED) members.push_back(i);
      end
      build_front(addr, members);
      return !below_front(addr, x);
    endfunction

    // -------------------------------------------------------------------------
    // Bounds of one read of one byte
    // -------------------------------------------------------------------------

    function void lower_bounds(req_t r, addr_t addr, ref int bounds[$]);
      int key;
      longint acq_acc;
      longint sys_acc;
      bit memory_read;
      bit memory_atomic;
      read_t rd;
      key = r.cluster * WAVES + r.wave;
      acq_acc = -1;
      sys_acc = -1;
      if (r.kind == R_LOAD) begin
        foreach (acquires[key][i]) begin
          if ((acquires[key][i].t_rsp < r.t_acc) && (acquires[key][i].t_acc > acq_acc)) begin
            acq_acc = acquires[key][i].t_acc;
          end
        end
        foreach (sys_acquires[key][i]) begin
          if ((sys_acquires[key][i].t_rsp < r.t_acc) && (sys_acquires[key][i].t_acc > sys_acc)) begin
            sys_acc = sys_acquires[key][i].t_acc;
          end
        end
      end
      memory_read = (r.kind == R_LOAD) && ((r.mtype == MTYPE_UNCACHED) ||
                                          ((r.mtype == MTYPE_SYSTEM) && (r.scope == SCOPE_SYSTEM)));
      memory_atomic = (r.kind == R_ATOMIC) && (r.mtype != MTYPE_AGENT);

      for (int i = (first_live(addr) > 1) ? first_live(addr) : 1; i < hist[addr].size(); i++) begin
        write_t w;
        bit bound;
        w = writes[hist[addr][i].wid];
        if (w.kind == W_CANCELLED) continue;
        bound = 1'b0;
        if (r.kind == R_ZB_READ) begin
          bound = (w.kind != W_HOST) && (w.t_vis < r.t_acc);
          if (bound) hit("rule.back_end_read");
        end else begin
          // Own store, cluster store
          if ((w.cluster == r.cluster) && (w.t_acc < r.t_acc)) begin
            if (is_store(w)) begin
              bound = 1'b1;
              hit((w.wave == r.wave) ? "rule.own_store" : "rule.cluster_store");
            end
            if ((w.kind == W_ATOMIC) && (w.wave == r.wave)) begin
              bound = 1'b1;
              hit("rule.own_atomic");
            end
          end

          // Message passing
          if (is_cluster_write(w)) begin
            foreach (mp_bounds[key][m]) begin
              if ((mp_bounds[key][m].from < r.t_acc) && (mp_bounds[key][m].cluster == w.cluster) &&
                  (w.t_acc < mp_bounds[key][m].t_rel)) begin
                bound = 1'b1;
                hit("rule.message_passing");
              end
            end
          end

          // Acquire at the point of coherence
          if ((r.mtype != MTYPE_UNCACHED) && (w.kind != W_HOST) && (w.t_vis < acq_acc)) begin
            bound = 1'b1;
            hit("rule.acquire");
          end
          if ((r.mtype == MTYPE_SYSTEM) && (w.t_mem < sys_acc)) begin
            bound = 1'b1;
            hit("rule.system_acquire");
          end

          // Reads performed in memory
          if ((memory_read || memory_atomic) && (w.t_mem < r.t_acc)) begin
            bound = 1'b1;
            hit("rule.memory_read");
          end

          // Atomics read the newest value
          if ((r.kind == R_ATOMIC) && (w.kind != W_HOST) && (w.t_vis < r.t_acc)) begin
            bound = 1'b1;
            hit("rule.atomic_newest");
          end
        end
        if (bound) bounds.push_back(i);
      end

      // Own read
      if ((r.kind == R_LOAD) && own_read.exists(read_key(key, addr))) begin
        rd = own_read[read_key(key, addr)];
        if (rd.t_last < r.t_acc) bounds.push_back(rd.wid_last);
        else if (rd.wid_prev >= 0 && rd.t_prev < r.t_acc) bounds.push_back(rd.wid_prev);
        hit("rule.own_read");
      end
    endfunction

    function longint read_key(int key, addr_t addr);
      return (longint'(key) << 40) | longint'(addr);
    endfunction

    // Entries of one byte that the read may return
    function void candidates(req_t r, addr_t addr, logic [7:0] value, ref int found[$],
                             output int allowed_any);
      int bounds [$];
      int younger[$];
      bit upper;
      open_byte(addr);
      lower_bounds(r, addr, bounds);
      upper = (r.kind == R_LOAD) && ((r.mtype == MTYPE_UNCACHED) ||
                                    ((r.mtype == MTYPE_SYSTEM) && (r.scope == SCOPE_SYSTEM)));
      if (upper) begin
        for (int i = (first_live(addr) > 1) ? first_live(addr) : 1; i < hist[addr].size(); i++) begin
          write_t w;
          w = writes[hist[addr][i].wid];
          if ((w.cluster == r.cluster) && is_cluster_write(w) && (w.t_acc > r.t_acc)) begin
            younger.push_back(i);
            hit("rule.uncached_upper");
          end
        end
      end
      allowed_any = 0;
      build_front(addr, bounds);
      for (int i = first_live(addr); i < hist[addr].size(); i++) begin
        write_t w;
        bit ok;
        w = writes[hist[addr][i].wid];
        if (w.kind == W_CANCELLED) continue;
        if (w.t_acc >= r.t_rsp) continue;
        ok = !below_front(addr, i);
        foreach (younger[y])
        if ((younger[y] == i) || precedes(addr, younger[y], i, CHAIN_DEPTH)) ok = 1'b0;
        if ((r.kind == R_ATOMIC) && (hist[addr][i].succ >= 0) && (hist[addr][i].succ != r.uid))
          ok = 1'b0;
        if (!ok) continue;
        allowed_any++;
        if (value_of(addr, i) == value) found.push_back(i);
      end
    endfunction

    function string allowed_list(req_t r, addr_t addr);
      string s;
      int bounds[$];
      s = "";
      lower_bounds(r, addr, bounds);
      for (int i = 0; i < hist[addr].size(); i++) begin
        write_t w;
        bit is_bound;
        w = writes[hist[addr][i].wid];
        is_bound = 1'b0;
        foreach (bounds[b]) if (bounds[b] == i) is_bound = 1'b1;
        s = {
          s,
          $sformatf(
              "\n      #%0d %02h kind %0d cluster %0d wave %0d acc %0d vis %0d mem %0d%s",
              i,
              value_of(
                  addr, i
              ),
              w.kind,
              w.cluster,
              w.wave,
              w.t_acc,
              (w.t_vis == NEVER) ? -1 : w.t_vis,
              (w.t_mem == NEVER) ? -1 : w.t_mem,
              is_bound ? " bound" : ""
          )
        };
      end
      return s;
    endfunction

    // -------------------------------------------------------------------------
    // Accepting requests
    // -------------------------------------------------------------------------

    function void core_accept(int uid, int cluster, int op, int scope, int sem, int mtype, int wave,
                              addr_t addr, mask_t mask, chunk_t wdata, int amo_op, int amo_size,
                              logic [63:0] amo_cmp, longint now);
      req_t r;
      r.uid = uid;
      r.cluster = cluster;
      r.wave = wave;
      r.scope = scope;
      r.sem = sem;
      r.mtype = mtype;
      r.addr = addr;
      r.mask = mask;
      r.wdata = wdata;
      r.amo_op = amo_op;
      r.amo_size = amo_size;
      r.amo_cmp = amo_cmp;
      r.t_acc = now;
      r.t_rsp = NEVER;
      r.wid = -1;
      r.may_err = may_fail(addr);
      r.expect_err = 1'b0;
      r.rel_prior = release_before(cluster, now);
      case (op)
        OP_LOAD:   r.kind = R_LOAD;
        OP_STORE:  r.kind = R_STORE;
        OP_ATOMIC: r.kind = R_ATOMIC;
        default:   r.kind = R_FENCE;
      endcase
      if ((r.kind != R_FENCE) && (mtype != MTYPE_AGENT) && managed(addr)) r.expect_err = 1'b1;
      if ((r.kind == R_ATOMIC) && (amo_op > AMO_CAS)) r.expect_err = 1'b1;
      if ((r.kind != R_FENCE) && lost_in((addr >> 7) << 7, 128)) r.may_err = 1'b1;
      hit($sformatf("op%0d.scope%0d.mtype%0d", op, scope, (op == OP_FENCE) ? 0 : mtype));
      if (op != OP_FENCE) note_mtype(addr, mtype);
      hit($sformatf("op%0d.sem%0d", op, sem));
      if (op == OP_ATOMIC) hit($sformatf("amo%0d.size%0d", amo_op, amo_size));
      if (r.expect_err) hit("error.expected");

      if (r.kind == R_STORE) begin
        bit rel;
        rel = is_release(r);
        if (!r.expect_err) begin
          r.wid = add_write(((sem == 2) || (sem == 3)) ? W_STORE_REL : W_STORE, cluster, wave, uid,
                            rel, now);
          for (int i = 0; i < 64; i++) begin
            if (mask[i]) void'(add_entry(((addr >> 6) << 6) + addr_t'(i), r.wid, wdata[8*i+:8]));
          end
          rewrite_sectors((addr >> 6) << 6, 256'(mask), 64);
        end
        if (!has_response(op, sem)) return;
      end
      if (r.kind == R_ATOMIC) atomic_open[uid] = now;
      open[uid] = r;
    endfunction

    // A back-end write counts as accepted once its request and every beat are
    function void zb_accept(int uid, int cluster, bit write, int size, addr_t addr, block_t data,
                            block_mask_t strb, longint now);
      req_t  r;
      addr_t base;
      r.uid = uid;
      r.kind = write ? R_ZB_WRITE : R_ZB_READ;
      r.cluster = cluster;
      r.wave = -1;
      r.scope = SCOPE_AGENT;
      r.sem = 0;
      r.mtype = MTYPE_AGENT;
      r.addr = addr;
      r.zb_size = size;
      r.t_acc = now;
      r.t_rsp = NEVER;
      r.may_err = may_fail(addr);
      r.expect_err = !write && lost_in(addr, zb_bytes(size));
      r.wid = -1;
      for (int k = 0; k < zb_bytes(size); k += 64) note_mtype(addr + addr_t'(k), MTYPE_AGENT);
      if (write) begin
        r.wid = add_write(W_ZB, -1, -1, uid, 1'b0, now);
        writes[r.wid].cluster = -1;
        base = (addr >> 8) << 8;
        for (int i = 0; i < 256; i++) begin
          if (strb[i]) void'(add_entry(base + addr_t'(i), r.wid, data[8*i+:8]));
        end
        rewrite_sectors(base, strb, 256);
        if ((trace_addr >> 8) == (addr >> 8)) begin
          $display("[%0d] back-end write uid %0d size %0d at %010h: strobe %0d data %02h for %010h",
                   now, uid, size, addr, strb[trace_addr[7:0]], data[8*trace_addr[7:0]+:8],
                   trace_addr);
        end
      end
      open[uid] = r;
    endfunction

    // A host write is performed in memory at once
    function void host_write(addr_t addr, logic [7:0] value, longint now);
      int wid;
      if (!chunk_known.exists(addr >> 6)) return;
      wid = add_write(W_HOST, -1, -1, -1, 1'b0, now);
      writes[wid].t_vis = now;
      writes[wid].t_mem = now;
      void'(add_entry(addr, wid, value));
    endfunction

    // -------------------------------------------------------------------------
    // Responses
    // -------------------------------------------------------------------------

    // Writes leave the open lists once bounded, so a release walks only the
    // writes it can still bound
    function void bound_cluster(int cluster, longint before_acc, longint now, bit system);
      int keep[$];
      foreach (open_vis[cluster][i]) begin
        int wid;
        wid = open_vis[cluster][i];
        if ((writes[wid].t_acc < before_acc) && (writes[wid].t_vis > now)) writes[wid].t_vis = now;
        if (writes[wid].t_vis == NEVER) keep.push_back(wid);
      end
      open_vis[cluster] = keep;
      if (!system) return;
      keep.delete();
      foreach (open_mem[cluster][i]) begin
        int wid;
        wid = open_mem[cluster][i];
        if ((writes[wid].t_acc < before_acc) && (writes[wid].t_mem > now)) writes[wid].t_mem = now;
        if (writes[wid].t_mem == NEVER) keep.push_back(wid);
      end
      open_mem[cluster] = keep;
    endfunction

    // Newest release of the cluster that had responded before the time given,
    // which must not be in the past. Releases that responded before the newest
    // one are folded into one floor.
    function longint release_before(int cluster, longint t);
      longint t_rel;
      t_rel = release_floor[cluster];
      foreach (releases[cluster][i]) begin
        if ((releases[cluster][i].t_rsp < t) && (releases[cluster][i].t_acc > t_rel)) begin
          t_rel = releases[cluster][i].t_acc;
        end
      end
      return t_rel;
    endfunction

    function void add_release(release_t rel);
      release_t keep[$];
      foreach (releases[rel.cluster][i]) begin
        if (releases[rel.cluster][i].t_rsp < rel.t_rsp) begin
          if (releases[rel.cluster][i].t_acc > release_floor[rel.cluster]) begin
            release_floor[rel.cluster] = releases[rel.cluster][i].t_acc;
          end
        end else begin
          keep.push_back(releases[rel.cluster][i]);
        end
      end
      keep.push_back(rel);
      releases[rel.cluster] = keep;
    endfunction

    function void core_response(int uid, bit err, chunk_t data, longint now);
      req_t r;
      if (!open.exists(uid)) begin
        fail(uid, $sformatf("response to request %0d that is not open", uid));
        return;
      end
      r = open[uid];
      open.delete(uid);
      r.t_rsp = now;
      r.err   = err;
      r.data  = {1536'd0, data};
      latest  = now;

      // The release action comes first, then the access
      // A system release that fails has done only its agent part
      if (is_release(r) && !(err && r.kind == R_ATOMIC)) begin
        release_t rel;
        rel.cluster = r.cluster;
        rel.t_acc   = r.t_acc;
        rel.t_rsp   = now;
        rel.scope   = (err && (r.scope == SCOPE_SYSTEM)) ? SCOPE_AGENT : r.scope;
        add_release(rel);
        bound_cluster(r.cluster, r.t_acc, now, rel.scope == SCOPE_SYSTEM);
      end
      if ((r.kind == R_STORE) && (r.wid > 0)) begin
        if (err) writes[r.wid].kind = W_CANCELLED;
        writes[r.wid].t_vis = now;
        if ((r.mtype == MTYPE_UNCACHED) && (r.scope == SCOPE_SYSTEM)) writes[r.wid].t_mem = now;
      end

      // Atomic write, known from the returned old value
      if (r.kind == R_ATOMIC) begin
        atomic_open.delete(uid);
        if (!err && !r.expect_err) add_atomic_write(r);
      end
      done_q.push_back(r);
      process();
    endfunction

    function void add_atomic_write(ref req_t r);
      logic [63:0] old;
      logic [63:0] operand;
      logic [63:0] result;
      int bytes;
      int lane;
      bit memory_atomic;
      bytes = r.amo_size ? 8 : 4;
      lane = int'(r.addr[5:0]);
      old = '0;
      operand = '0;
      for (int i = 0; i < bytes; i++) begin
        old[8*i+:8] = r.data[8*(lane+i)+:8];
        operand[8*i+:8] = r.wdata[8*(lane+i)+:8];
      end
      result = amo_apply(r.amo_op, r.amo_size, old, operand, r.amo_cmp);
      memory_atomic = (r.mtype != MTYPE_AGENT);
      r.wid = add_write(W_ATOMIC, r.cluster, r.wave, r.uid, is_release(r), r.t_acc);
      writes[r.wid].t_rel_prior = r.rel_prior;
      writes[r.wid].t_vis = r.t_rsp;
      if (memory_atomic) writes[r.wid].t_mem = r.t_rsp;
      for (int i = 0; i < bytes; i++) begin
        r.amo_entry[i] = add_entry(r.addr + addr_t'(i), r.wid, result[8*i+:8]);
      end
    endfunction

    // Back-end response. A read arrives whole, as the beats assembled.
    function void zb_response(int uid, bit err, block_t data, longint now);
      req_t r;
      if (!open.exists(uid)) begin
        fail(uid, $sformatf("back-end response to request %0d that is not open", uid));
        return;
      end
      r = open[uid];
      open.delete(uid);
      r.t_rsp = now;
      r.err   = err;
      r.data  = data;
      latest  = now;
      if (r.kind == R_ZB_WRITE) begin
        writes[r.wid].t_vis = now;
        if (err) writes[r.wid].kind = W_CANCELLED;
      end
      done_q.push_back(r);
      process();
    endfunction

    // Writes at the point of coherence before start are in memory at done
    function void flush_done(longint start, longint now);
      foreach (writes[i]) begin
        if ((writes[i].t_vis < start) && (writes[i].t_mem > now)) writes[i].t_mem = now;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Checking, in response order
    // -------------------------------------------------------------------------

    // A read is checked once every atomic accepted before its response has
    // responded, because such an atomic's value may be the one it returned.
    function void process();
      while (done_q.size() > 0) begin
        bit waiting;
        waiting = 1'b0;
        foreach (atomic_open[u]) if (atomic_open[u] < done_q[0].t_rsp) waiting = 1'b1;
        if (waiting) return;
        check(done_q.pop_front());
        if (prune && ((checks_done % COMPACT_EVERY) == 0)) compact();
      end
    endfunction

    // -------------------------------------------------------------------------
    // Pruning
    // -------------------------------------------------------------------------

    // A message-passing bound whose start is older than every read of its
    // wavefront still to be checked applies to all of them, so only the one
    // with the newest release is kept per writing cluster
    function void compact_bounds();
      longint oldest_read[int];
      foreach (open[u]) begin
        int key;
        key = open[u].cluster * WAVES + open[u].wave;
        if ((open[u].wave >= 0) && (!oldest_read.exists(key) || (open[u].t_acc < oldest_read[key])))
          oldest_read[key] = open[u].t_acc;
      end
      foreach (done_q[i]) begin
        int key;
        key = done_q[i].cluster * WAVES + done_q[i].wave;
        if ((done_q[i].wave >= 0) && (!oldest_read.exists(key) ||
                                      (done_q[i].t_acc < oldest_read[key])))
          oldest_read[key] = done_q[i].t_acc;
      end
      for (int key = 0; key < WAVE_KEYS; key++) begin
        bound_t keep[$];
        int newest[CLUSTERS];
        longint limit;
        if (mp_bounds[key].size() <= CLUSTERS) continue;
        limit = oldest_read.exists(key) ? oldest_read[key] : NEVER;
        foreach (newest[c]) newest[c] = -1;
        foreach (mp_bounds[key][m]) begin
          bound_t b;
          b = mp_bounds[key][m];
          if (b.from >= limit) keep.push_back(b);
          else if ((newest[b.cluster] < 0) || (b.t_rel > mp_bounds[key][newest[b.cluster]].t_rel))
            newest[b.cluster] = m;
        end
        foreach (newest[c]) if (newest[c] >= 0) keep.push_front(mp_bounds[key][newest[c]]);
        mp_bounds[key] = keep;
      end
    endfunction

    // Newest acquire of a wavefront that responded before t
    function longint acquired_before(int key, longint t);
      longint t_acq;
      t_acq = -1;
      foreach (acquires[key][i]) begin
        if ((acquires[key][i].t_rsp < t) && (acquires[key][i].t_acc > t_acq)) begin
          t_acq = acquires[key][i].t_acc;
        end
      end
      return t_acq;
    endfunction

    // Entry j as an anchor: a write that is a lower bound of every read that
    // class k can still make (k < CLUSTERS: loads of that cluster, k ==
    // CLUSTERS: back-end reads and atomics), for reads accepted from t_old on
    function bit anchors(write_t w, int k, int mtype, longint t_old, longint acquired);
      if ((w.kind == W_INITIAL) || (w.kind == W_CANCELLED)) return 1'b0;
      if (k == CLUSTERS) return (w.kind != W_HOST) && (w.t_vis < t_old);
      if (is_store(w) && (w.cluster == k) && (w.t_acc < t_old)) return 1'b1;
      if (mtype == MTYPE_UNCACHED) return w.t_mem < t_old;
      return (w.kind != W_HOST) && (w.t_vis < acquired);
    endfunction

    // A prefix of a byte's history is skipped by every later check once each
    // of its entries was visible before the acceptance of an anchor of every
    // class of reader. Such an entry is below the front of any later read, so
    // it can no longer be returned, and the front it would add as a bound is
    // covered by the anchor. Entries stay in place, so chains and own reads
    // that point at them still resolve.
    function void compact_histories();
      longint t_old;
      longint acquired[CLUSTERS];
      addr_t short[$];
      t_old = latest;
      foreach (open[u]) if (open[u].t_acc < t_old) t_old = open[u].t_acc;
      foreach (done_q[i]) if (done_q[i].t_acc < t_old) t_old = done_q[i].t_acc;
      for (int c = 0; c < CLUSTERS; c++) begin
        acquired[c] = NEVER;
        for (int w = 0; w < WAVES; w++) begin
          longint t_acq;
          t_acq = acquired_before(c * WAVES + w, t_old);
          if (t_acq < acquired[c]) acquired[c] = t_acq;
        end
      end

      foreach (long_bytes[addr]) begin
        int start;
        int size;
        int mtype;
        int p;
        longint best[CLUSTERS+1];
        longint limit[$];
        start = first_live(addr);
        size  = hist[addr].size();
        mtype = chunk_mtype.exists(addr >> 6) ? chunk_mtype[addr>>6] : MTYPE_AGENT;
        if (mtype < 0) continue;

        // Newest anchor of each class after each entry
        foreach (best[k]) best[k] = -2;
        limit = {};
        for (int j = size - 1; j >= start; j--) begin
          longint lowest;
          write_t w;
          lowest = NEVER;
          foreach (best[k]) if (best[k] < lowest) lowest = best[k];
          limit.push_front(lowest);
          w = writes[hist[addr][j].wid];
          for (int k = 0; k <= CLUSTERS; k++) begin
            if (anchors(w, k, mtype, t_old, (k < CLUSTERS) ? acquired[k] : NEVER) &&
                (w.t_acc > best[k]))
              best[k] = w.t_acc;
          end
        end

        // Longest prefix whose entries and their chains lie below the anchors
        p = start;
        while (p < size - 1) begin
          write_t w;
          bit chain_ok;
          int current;
          w = writes[hist[addr][p].wid];
          if ((w.kind != W_CANCELLED) && !(w.t_vis < limit[p-start])) break;
          chain_ok = 1'b1;
          current  = hist[addr][p].pred;
          for (int step = 0; (step < CHAIN_DEPTH) && (current >= 0); step++) begin
            if (current >= p) chain_ok = 1'b0;
            current = hist[addr][current].pred;
          end
          if (!chain_ok) break;
          if (!pruned_values.exists(addr)) pruned_values[addr] = '0;
          pruned_values[addr][value_of(addr, p)] = 1'b1;
          p++;
        end
        if (p > start) begin
          entries_pruned += p - start;
          live_from[addr] = p;
        end
        if (size - p < LONG_HISTORY) short.push_back(addr);
      end
      foreach (short[i]) long_bytes.delete(short[i]);
    endfunction

    function void compact();
      compact_bounds();
      compact_histories();
    endfunction

    // Every remaining check, at the end of a run or before a reset
    function void drain();
      atomic_open.delete();
      while (done_q.size() > 0) check(done_q.pop_front());
    endfunction

    // With hold_errors set, a test collects the mismatches of each case itself
    function void fail(int uid, string text);
      if (hold_errors) begin
        held_errors.push_back(text);
        last_case = text;
        if (uid >= 0) verdict[uid] = 1;
        return;
      end
      error_count++;
      errors.push_back(text);
      last_case = text;
      if (uid >= 0) verdict[uid] = 1;
    endfunction

    function string describe(req_t r);
      string kind;
      case (r.kind)
        R_LOAD: kind = "load";
        R_STORE: kind = ((r.sem == 2) || (r.sem == 3)) ? "store-release" : "store";
        R_ATOMIC: kind = $sformatf("atomic op %0d size %0d", r.amo_op, r.amo_size);
        R_FENCE: kind = "fence";
        R_ZB_READ: kind = $sformatf("back-end read size %0d", r.zb_size);
        default: kind = $sformatf("back-end write size %0d", r.zb_size);
      endcase
      return $sformatf(
          "%s uid %0d cluster %0d wave %0d addr %010h scope %0d sem %0d mtype %0d accepted %0d responded %0d",
          kind,
          r.uid,
          r.cluster,
          r.wave,
          r.addr,
          r.scope,
          r.sem,
          r.mtype,
          r.t_acc,
          r.t_rsp
      );
    endfunction

    function void check(req_t r);
      bit bad;
      checks_done++;
      bad = 1'b0;
      verdict[r.uid] = 0;

      // Error responses
      if (r.err && !r.expect_err && !r.may_err && !release_may_fail(r)) begin
        fail(r.uid, {"unexpected error response: ", describe(r)});
        return;
      end
      if (!r.err && r.expect_err) begin
        fail(r.uid, {"missing error response: ", describe(r)});
        return;
      end
      if (r.err) begin
        hit(r.expect_err ? "error.required" : "error.injected");
        if (!r.expect_err && !r.may_err) hit("error.release_after_failed_write");
        return;
      end

      case (r.kind)
        R_LOAD: check_read(r, ((r.addr >> 6) << 6), 64, 1'b1);
        R_ZB_READ: check_zb_read(r);
        R_ATOMIC: check_atomic(r);
        R_FENCE, R_STORE, R_ZB_WRITE: begin
          if (r.kind != R_ZB_WRITE && r.data != '0) begin
            fail(r.uid, {"response data not zero: ", describe(r)});
          end
        end
        default: ;
      endcase

      // Acquire action after the access
      if (is_acquire(r)) take_acquire(r);
    endfunction

    function void take_acquire(req_t r);
      int key;
      acquire_t a;
      key = r.cluster * WAVES + r.wave;
      a.t_acc = r.t_acc;
      a.t_rsp = r.t_rsp;
      a.scope = r.scope;
      acquires[key].push_back(a);
      if (acquires[key].size() > ACQUIRES_KEPT) void'(acquires[key].pop_front());
      if (r.scope == SCOPE_SYSTEM) begin
        sys_acquires[key].push_back(a);
        if (sys_acquires[key].size() > ACQUIRES_KEPT) void'(sys_acquires[key].pop_front());
      end
      for (int i = observed[key].size() - 1; i >= 0; i--) begin
        if ((observed[key][i].t_obs <= r.t_acc) || (observed[key][i].uid == r.uid)) begin
          bound_t b;
          b.cluster = observed[key][i].cluster;
          b.t_rel = observed[key][i].t_rel;
          b.from = r.t_rsp;
          mp_bounds[key].push_back(b);
          observed[key].delete(i);
        end
      end
    endfunction

    // Release that a read of this write observes, as the acceptance time of
    // the release (every store of the writer accepted before it is covered)
    function longint release_seen(write_t w);
      if (!is_cluster_write(w)) return -1;
      return w.releases ? w.t_acc : w.t_rel_prior;
    endfunction

    function void note_read(req_t r, addr_t addr, int entry, bit unique_value);
      int key;
      longint rk;
      read_t rd;
      write_t w;
      key = r.cluster * WAVES + r.wave;
      rk  = read_key(key, addr);
      if (own_read.exists(rk)) begin
        rd = own_read[rk];
        rd.wid_prev = rd.wid_last;
        rd.t_prev = rd.t_last;
      end else begin
        rd.wid_prev = -1;
        rd.t_prev   = NEVER;
      end
      rd.wid_last = entry;
      rd.t_last = r.t_rsp;
      own_read[rk] = rd;

      // Message passing needs an unambiguous value
      w = writes[hist[addr][entry].wid];
      if (unique_value && (release_seen(w) >= 0)) begin
        observe_t o;
        o.cluster = w.cluster;
        o.t_rel = release_seen(w);
        o.t_obs = r.t_rsp;
        o.uid = r.uid;
        foreach (observed[key][i]) begin
          if ((observed[key][i].cluster == o.cluster) && (observed[key][i].t_rel >= o.t_rel))
            return;
        end
        observed[key].push_back(o);
      end
    endfunction

    function void check_read(req_t r, addr_t base, int count, bit core);
      for (int i = 0; i < count; i++) begin
        addr_t a;
        logic [7:0] v;
        int found[$];
        int allowed;
        a = base + addr_t'(i);
        v = r.data[8*i+:8];
        candidates(r, a, v, found, allowed);
        bytes_checked++;
        if (found.size() == 0) begin
          fail(r.uid, $sformatf(
               "value %02h at %010h not allowed for %s%s", v, a, describe(r), allowed_list(r, a)));
          return;
        end
        if (core) note_read(r, a, found[0], found.size() == 1 && value_unique(a, v));
      end
    endfunction

    function bit value_unique(addr_t addr, logic [7:0] value);
      int n;
      n = (pruned_values.exists(addr) && pruned_values[addr][value]) ? 1 : 0;
      for (int i = first_live(addr); i < hist[addr].size(); i++) if (value_of(addr, i) == value) n++;
      return n == 1;
    endfunction

    function void check_zb_read(req_t r);
      int bytes;
      addr_t base;
      req_t view;
      bytes = zb_bytes(r.zb_size);
      base  = (r.addr / addr_t'(bytes)) * addr_t'(bytes);

      // Data sits at its chunk lanes in a 256-byte block image
      for (int i = 0; i < bytes; i++) begin
        addr_t a;
        int found[$];
        int allowed;
        logic [7:0] v;
        a = base + addr_t'(i);
        v = r.data[8*int'(a[7:0])+:8];
        candidates(r, a, v, found, allowed);
        bytes_checked++;
        if (found.size() == 0) begin
          fail(r.uid, $sformatf(
               "value %02h at %010h not allowed for %s%s", v, a, describe(r), allowed_list(r, a)));
          return;
        end
      end
    endfunction

    function void check_atomic(req_t r);
      int bytes;
      int lane;
      int found_entries[8][$];
      int found_wids[8][$];
      int unique_wid;
      unique_wid = -1;
      bytes = r.amo_size ? 8 : 4;
      lane = int'(r.addr[5:0]);
      for (int i = 0; i < 64; i++) begin
        if (((i < lane) || (i >= lane + bytes)) && (r.data[8*i+:8] != 8'h00)) begin
          fail(r.uid, $sformatf("atomic response byte %0d not zero: %s", i, describe(r)));
          return;
        end
      end
      for (int i = 0; i < bytes; i++) begin
        addr_t a;
        int found[$];
        int allowed;
        logic [7:0] v;
        int self;
        a = r.addr + addr_t'(i);
        v = r.data[8*(lane+i)+:8];
        self = r.amo_entry[i];
        candidates(r, a, v, found, allowed);
        for (int f = found.size() - 1; f >= 0; f--) if (found[f] == self) found.delete(f);
        bytes_checked++;
        if (found.size() == 0) begin
          fail(r.uid, $sformatf(
               "atomic old value %02h at %010h not allowed for %s%s",
               v,
               a,
               describe(
                   r
               ),
               allowed_list(
                   r, a
               )
               ));
          return;
        end
        foreach (found[f]) found_wids[i].push_back(hist[a][found[f]].wid);
        found_entries[i] = found;
      end

      // The write the atomic read is claimed only when it is unambiguous,
      // because equal bytes of several writes cannot be told apart
      for (int i = 0; i < bytes; i++) begin
        if (found_entries[i].size() == 1) begin
          unique_wid = found_wids[i][0];
          break;
        end
      end
      for (int i = 0; i < bytes; i++) begin
        addr_t a;
        int pick;
        a = r.addr + addr_t'(i);
        pick = -1;
        if (found_entries[i].size() == 1) pick = found_entries[i][0];
        else if (unique_wid >= 0) begin
          foreach (found_wids[i][f]) if (found_wids[i][f] == unique_wid) pick = found_entries[i][f];
        end
        if (pick < 0) continue;
        hist[a][r.amo_entry[i]].pred = pick;
        hist[a][pick].succ = r.uid;
        if (pick != 0) hit("rule.atomic_chain");
      end
    endfunction

    // -------------------------------------------------------------------------
    // Final memory image
    // -------------------------------------------------------------------------

    function void known_addresses(ref addr_t list[$]);
      foreach (hist[a]) list.push_back(a);
    endfunction

    // Memory must hold a value that no other write is known to follow
    function bit final_check(addr_t addr, logic [7:0] memory_value);
      string allowed;
      int members[$];
      allowed = "";
      for (int i = 0; i < hist[addr].size(); i++) begin
        if (writes[hist[addr][i].wid].kind != W_CANCELLED) members.push_back(i);
      end
      build_front(addr, members);
      for (int i = 0; i < hist[addr].size(); i++) begin
        if (writes[hist[addr][i].wid].kind == W_CANCELLED) continue;
        if (below_front(addr, i)) continue;
        if (value_of(addr, i) == memory_value) return 1'b1;
        allowed = {allowed, $sformatf(" %02h", value_of(addr, i))};
      end
      fail(-1, $sformatf(
           "memory %010h holds %02h, the last writes allow%s", addr, memory_value, allowed));
      return 1'b0;
    endfunction

    function int open_count();
      return open.size() + done_q.size();
    endfunction

  endclass

  // Shared by every bus-functional model of a testbench
  thb_ref_model model;

endpackage
