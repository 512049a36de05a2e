// =============================================================================
// tb_l1.sv
// Unit test for the L1 and its scope unit
// =============================================================================

`include "thb_defs.vh"

module tb_l1;

  localparam int SLICES = `THB_NUM_SLICES;
  localparam int BEAT_W = `THB_BEAT_W;
  localparam int REQ_W = `THB_XREQ_W;
  localparam int WD_W = `THB_XWD_W;
  localparam int RSP_W = `THB_XRSP_W;
  localparam int ACK_W = `THB_XACK_W;
  localparam int WAVES = `THB_WAVES;
  localparam int TAGS = 1 << `THB_CORE_TAG_W;
  localparam int HIT_LIMIT = 8;
  localparam longint WATCHDOG_CYCLES = 400000;
  localparam longint DRAIN_LIMIT = 20000;

  `include "thb_slice_hash.vh"

  // ===========================================================================
  // Clock, reset and the design
  // ===========================================================================

  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;
  longint                         cycle = 0;

  logic                           s_core_valid;
  logic                           s_core_ready;
  logic   [        `THB_OP_W-1:0] s_core_op;
  logic   [     `THB_SCOPE_W-1:0] s_core_scope;
  logic   [       `THB_SEM_W-1:0] s_core_sem;
  logic   [     `THB_MTYPE_W-1:0] s_core_mtype;
  logic   [      `THB_WAVE_W-1:0] s_core_wave;
  logic   [  `THB_CORE_TAG_W-1:0] s_core_tag;
  logic   [      `THB_ADDR_W-1:0] s_core_addr;
  logic   [      `THB_MASK_W-1:0] s_core_mask;
  logic   [           BEAT_W-1:0] s_core_wdata;
  logic   [    `THB_AMO_OP_W-1:0] s_core_amo_op;
  logic                           s_core_amo_size;
  logic   [  `THB_AMO_DATA_W-1:0] s_core_amo_cmp;
  logic                           s_core_rsp_valid;
  logic                           s_core_rsp_ready;
  logic   [  `THB_CORE_TAG_W-1:0] s_core_rsp_tag;
  logic   [           BEAT_W-1:0] s_core_rsp_data;
  logic                           s_core_rsp_err;
  logic                           s_zb_valid;
  logic                           s_zb_ready;
  logic                           s_zb_write;
  logic   [      `THB_SIZE_W-1:0] s_zb_size;
  logic   [      `THB_ADDR_W-1:0] s_zb_addr;
  logic   [    `THB_ZB_TAG_W-1:0] s_zb_tag;
  logic                           s_zb_wvalid;
  logic                           s_zb_wready;
  logic   [           BEAT_W-1:0] s_zb_wdata;
  logic   [      `THB_MASK_W-1:0] s_zb_wstrb;
  logic                           s_zb_wlast;
  logic                           s_zb_rsp_valid;
  logic                           s_zb_rsp_ready;
  logic   [    `THB_ZB_TAG_W-1:0] s_zb_rsp_tag;
  logic                           s_zb_rsp_write;
  logic   [           BEAT_W-1:0] s_zb_rsp_data;
  logic   [`THB_BEAT_INDEX_W-1:0] s_zb_rsp_beat;
  logic                           s_zb_rsp_last;
  logic                           s_zb_rsp_err;
  logic                           m_req_valid;
  logic   [     `THB_SLICE_W-1:0] m_req_slice;
  logic   [            REQ_W-1:0] m_req_data;
  logic   [           SLICES-1:0] s_req_credit;
  logic                           m_wd_valid;
  logic   [     `THB_SLICE_W-1:0] m_wd_slice;
  logic   [             WD_W-1:0] m_wd_data;
  logic   [           SLICES-1:0] s_wd_credit;
  logic                           s_rsp_valid;
  logic                           s_rsp_ready;
  logic   [            RSP_W-1:0] s_rsp_data;
  logic                           s_ack_valid;
  logic                           s_ack_ready;
  logic   [            ACK_W-1:0] s_ack_data;
  logic   [  `THB_CFG_IDLE_W-1:0] cfg_wcb_idle;
  logic                           m_evt_valid;
  logic   [       `THB_EVT_W-1:0] m_evt_data;
  logic                           init_done;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  thb_l1 dut (.*);

  // ===========================================================================
  // Test state
  // ===========================================================================

  string  test_case = "setup";
  int     seed = 1;
  int     errors = 0;
  longint events_seen = 0;
  longint events_tag = 0;
  longint events_data = 0;
  longint events_transit = 0;
  longint events_fatal = 0;

  // Error responses allowed for one wavefront or for all, and required for
  // every request accepted after a fatal record
  int     err_ok_wave = -1;
  bit     err_all = 0;
  bit     err_required = 0;

  // A system release of this wavefront must fail, and its access must not be
  // performed, while the L2 model sets the error bit of barrier acknowledgements
  int     rel_fail_wave = -1;
  longint rel_fail_responses = 0;
  longint fatal_cycle = 0;
  longint err_responses = 0;
  longint poisoned_beats = 0;

  task automatic fail(string msg);
    $display("MISMATCH case %s cycle %0d: %s", test_case, cycle, msg);
    $fatal(1, "case %s failed", test_case);
  endtask

  // L1 error events seen, in order
  logic [`THB_EVT_W-1:0] last_event;
  logic [`THB_EVT_W-1:0] event_log  [$];

  // ===========================================================================
  // Reference: coherence order per byte at the L2 model
  // ===========================================================================

  typedef struct {
    byte unsigned val;
    longint seq;
  } hist_t;

  typedef struct {
    int id;
    bit atomic;
    byte unsigned val;
    longint accept;
    bit [1:0] mtype;
  } pend_t;

  hist_t        hist           [longint] [$];
  pend_t        pend           [longint] [$];
  int           wr_pos         [int];
  longint       wr_accept      [int];
  int           last_wr        [longint];
  longint       write_seq = 1;
  int           next_wr_id = 1;
  longint       reset_seq = 0;
  byte unsigned store_ctr      [longint];

  function automatic byte unsigned init_val(longint a);
    return byte'((a * 131 + 7) ^ (a >> 8) ^ seed);
  endfunction

  function automatic void touch(longint a);
    hist_t h;
    if (!hist.exists(a)) begin
      h.val = init_val(a);
      h.seq = 0;
      hist[a].push_back(h);
    end
  endfunction

  function automatic byte unsigned mem_read(longint a);
    touch(a);
    return hist[a][hist[a].size()-1].val;
  endfunction

  // A write performed at the L2 model. A cluster write of a known memory type
  // (mtype 0 to 2) retires only stores accepted with that type. A dropped
  // write changes nothing and still retires the stores it carries.
  function automatic void mem_write(longint a, byte unsigned v, bit from_cluster, bit atomic,
                                    int mtype = -1, bit dropped = 0);
    hist_t h;
    int pos;
    touch(a);
    if (!dropped) begin
      h.val = v;
      h.seq = write_seq++;
      hist[a].push_back(h);
    end
    pos = hist[a].size() - 1;
    if (!from_cluster || !pend.exists(a)) return;
    if (atomic) begin
      for (int i = 0; i < pend[a].size(); i++) begin
        if (pend[a][i].atomic) begin
          wr_pos[pend[a][i].id] = pos;
          for (int j = 0; j < i; j++) wr_pos[pend[a][j].id] = pos;
          for (int j = 0; j <= i; j++) void'(pend[a].pop_front());
          return;
        end
      end
    end else begin
      for (int i = pend[a].size() - 1; i >= 0; i--) begin
        if (!pend[a][i].atomic && pend[a][i].val == v) begin
          for (int j = 0; j <= i; j++) begin
            if (mtype >= 0 && !pend[a][j].atomic && pend[a][j].mtype != 2'(mtype)) begin
              $display("MISMATCH case %s cycle %0d: store to %h accepted with memory type %0d was performed with type %0d",
                       test_case, cycle, a, pend[a][j].mtype, mtype);
              $fatal(1, "case %s failed", test_case);
            end
          end
          for (int j = 0; j <= i; j++) wr_pos[pend[a][j].id] = pos;
          for (int j = 0; j <= i; j++) void'(pend[a].pop_front());
          return;
        end
      end
    end
  endfunction

  // A poisoned byte written at the L2 model: it retires the cluster stores
  // that it carries, whatever its value
  bit poisoned_addr[longint];

  function automatic void mem_write_poisoned(longint a, byte unsigned v);
    hist_t h;
    touch(a);
    h.val = v;
    h.seq = write_seq++;
    hist[a].push_back(h);
    poisoned_addr[a] = 1;
    if (!pend.exists(a)) return;
    while (pend[a].size() != 0 && !pend[a][0].atomic) begin
      wr_pos[pend[a][0].id] = hist[a].size() - 1;
      void'(pend[a].pop_front());
    end
  endfunction

  // A cluster store or atomic accepted by the L1
  function automatic int cluster_write(longint a, bit atomic, byte unsigned v, bit [1:0] mtype);
    pend_t p;
    p.id = next_wr_id++;
    p.atomic = atomic;
    p.val = v;
    p.mtype = mtype;
    p.accept = cycle;
    pend[a].push_back(p);
    wr_accept[p.id] = cycle;
    last_wr[a] = p.id;
    return p.id;
  endfunction

  function automatic byte unsigned next_store_val(longint a);
    if (!store_ctr.exists(a)) store_ctr[a] = 0;
    store_ctr[a] = (store_ctr[a] + 1) % 8'd120;
    return store_ctr[a] + 8'd1;
  endfunction

  // Lowest allowed position for a floor sequence number
  function automatic int pos_at_seq(longint a, longint floor_seq);
    int p = 0;
    touch(a);
    for (int i = 0; i < hist[a].size(); i++) if (hist[a][i].seq < floor_seq || i == 0) p = i;
    return p;
  endfunction

  // ===========================================================================
  // Cluster model
  // ===========================================================================

  typedef struct {
    bit [1:0] op;
    bit [1:0] scope;
    bit [1:0] sem;
    bit [1:0] mtype;
    int wave;
    longint addr;
    bit [63:0] mask;
    bit [BEAT_W-1:0] wdata;
    bit [3:0] amo_op;
    bit amo_size;
    bit [63:0] amo_cmp;
  } creq_t;

  typedef struct {
    creq_t r;
    longint accept;
    int bound[64];
    int floor[64];
    longint acq_seq;
    int atom_id;
    bit blocking;
  } out_t;

  creq_t         wave_q           [WAVES]  [$];
  bit            wave_blocked     [WAVES];
  int            wave_out         [WAVES];
  out_t          outstanding      [int];
  bit            tag_busy         [ TAGS];
  int            own_floor        [int]    [longint];
  longint        acq_seq          [WAVES];
  int            atom_pending     [longint][$];
  bit     [63:0] atom_old         [int];
  int            rr_wave = 0;
  longint        responses = 0;
  longint        hit_latency = -1;
  int            latency_tag = -1;

  function automatic bit is_blocking(creq_t r);
    bit [1:0] s = (r.op == `THB_OP_FENCE && r.sem == 0) ? 2'd3 : r.sem;
    if (r.op == `THB_OP_FENCE) return 1;
    if (r.op == `THB_OP_LOAD) return s[0] && r.scope != `THB_SCOPE_WG;
    if (r.op == `THB_OP_STORE) return s[1];
    return s != 0;
  endfunction

  function automatic bit has_response(creq_t r);
    if (r.op == `THB_OP_STORE) return r.sem[1];
    return 1;
  endfunction

  function automatic bit sys_release(creq_t r);
    bit [1:0] s = (r.op == `THB_OP_FENCE && r.sem == 0) ? 2'd3 : r.sem;
    return r.scope == `THB_SCOPE_SYSTEM && r.op != `THB_OP_LOAD && s[1];
  endfunction

  // A system-coherent or uncached load of a managed line completes with an
  // error at the L2 model
  function automatic bit wrong_type_load(creq_t r);
    return r.op == `THB_OP_LOAD && managed_line.exists(r.addr >> 7) && r.mtype != `THB_MTYPE_AGENT;
  endfunction

  function automatic int free_tag();
    for (int t = 0; t < TAGS; t++) if (!tag_busy[t]) return t;
    return -1;
  endfunction

  // Record an accepted request in the reference model
  task automatic accept(creq_t r, int tag);
    out_t   o;
    longint base = {r.addr[39:6], 6'd0};
    o.r = r;
    o.accept = cycle;
    o.acq_seq = acq_seq[r.wave];
    o.atom_id = 0;
    o.blocking = is_blocking(r);
    for (int b = 0; b < 64; b++) begin
      longint a = base + b;
      o.bound[b] = last_wr.exists(a) ? last_wr[a] : 0;
      o.floor[b] = (own_floor.exists(r.wave) && own_floor[r.wave].exists(a)) ?
          own_floor[r.wave][a] : 0;
    end
    if (r.op == `THB_OP_STORE) begin
      for (int b = 0; b < 64; b++) begin
        if (r.mask[b]) void'(cluster_write(base + b, 0, r.wdata[8*b+:8], r.mtype));
      end
    end
    if (r.op == `THB_OP_ATOMIC) begin
      int n = r.amo_size ? 8 : 4;
      int id = 0;
      for (int b = 0; b < n; b++) id = cluster_write(r.addr + b, 1, 0, r.mtype);
      o.atom_id = id;
      atom_pending[r.addr].push_back(id);
    end
    // Acquires raise the floor of later loads to what L2 held now
    if (o.blocking && (r.op != `THB_OP_STORE) && r.scope != `THB_SCOPE_WG &&
        ((r.op == `THB_OP_FENCE && (r.sem == 0 || r.sem[0])) || (r.op != `THB_OP_FENCE && r.sem[0]))) begin
      o.acq_seq = write_seq;
    end
    if (has_response(r)) begin
      outstanding[tag] = o;
      tag_busy[tag] = 1;
      wave_out[r.wave]++;
    end
    if (o.blocking) wave_blocked[r.wave] = 1;
  endtask

  // Check every byte of a load response against the allowed window
  task automatic check_load(out_t o, bit [BEAT_W-1:0] data);
    longint base = {o.r.addr[39:6], 6'd0};
    for (int b = 0; b < 64; b++) begin
      longint a = base + b;
      byte unsigned v = data[8*b+:8];
      int lb = o.floor[b];
      int wid = o.bound[b];
      bit ok = 0;
      bit bound_pending = 0;
      int p;
      touch(a);
      p = pos_at_seq(a, o.acq_seq > reset_seq ? o.acq_seq : reset_seq);
      if (p > lb) lb = p;
      if (wid != 0) begin
        if (wr_pos.exists(wid)) begin
          if (wr_pos[wid] > lb) lb = wr_pos[wid];
        end else begin
          bound_pending = 1;
        end
      end
      if (!bound_pending) begin
        for (int i = lb; i < hist[a].size(); i++) if (hist[a][i].val == v) ok = 1;
      end
      if (pend.exists(a)) begin
        for (int i = 0; i < pend[a].size(); i++) begin
          if (!pend[a][i].atomic && pend[a][i].id >= wid && pend[a][i].val == v) ok = 1;
        end
      end
      if (!ok) begin
        fail($sformatf(
             "load tag wave %0d addr %h byte %0d returned %02h, bound write %0d%s, floor pos %0d, newest %02h",
             o.r.wave,
             o.r.addr,
             b,
             v,
             wid,
             bound_pending ? " pending" : "",
             lb,
             hist[a][hist[a].size()-1].val
             ));
      end
      // Own read floor
      for (int i = hist[a].size() - 1; i >= lb; i--) begin
        if (hist[a][i].val == v) begin
          if (!own_floor.exists(
                  o.r.wave
              ) || !own_floor[o.r.wave].exists(
                  a
              ) || own_floor[o.r.wave][a] < i)
            own_floor[o.r.wave][a] = i;
          break;
        end
      end
    end
  endtask

  // A failed store-release or atomic leaves the model's pending writes
  task automatic cancel_access(out_t o);
    longint base = {o.r.addr[39:6], 6'd0};
    if (o.r.op == `THB_OP_STORE || o.r.op == `THB_OP_ATOMIC) begin
      for (int b = 0; b < 64; b++) begin
        longint a = base + b;
        if (!o.r.mask[b] || !pend.exists(a)) continue;
        for (int i = pend[a].size() - 1; i >= 0; i--) begin
          if (pend[a][i].accept == o.accept && pend[a][i].atomic == (o.r.op == `THB_OP_ATOMIC)) begin
            if (last_wr.exists(a) && last_wr[a] == pend[a][i].id) last_wr.delete(a);
            pend[a].delete(i);
          end
        end
      end
    end
    if (o.r.op == `THB_OP_ATOMIC) begin
      foreach (atom_pending[o.r.addr][i]) begin
        if (atom_pending[o.r.addr][i] == o.atom_id) begin
          atom_pending[o.r.addr].delete(i);
          break;
        end
      end
    end
  endtask

  // Every cluster write accepted before a release must be in L2 by its response
  task automatic check_release(out_t o, bit cluster_wide);
    foreach (pend[a]) begin
      foreach (pend[a][i]) begin
        if ((cluster_wide && pend[a][i].accept < o.accept) ||
            (o.r.op == `THB_OP_STORE && pend[a][i].accept == o.accept)) begin
          $display("pending value %02h, history:", pend[a][i].val);
          foreach (hist[a][k]) $display("  %02h seq %0d", hist[a][k].val, hist[a][k].seq);
          fail($sformatf(
               "release of wave %0d (accepted %0d) responded with write %0d to %h accepted %0d still pending",
               o.r.wave,
               o.accept,
               pend[a][i].id,
               a,
               pend[a][i].accept
               ));
        end
      end
    end
  endtask

  // Response check
  always @(posedge clk) begin
    if (rst_n && s_core_rsp_valid && s_core_rsp_ready) begin
      automatic int t = s_core_rsp_tag;
      out_t o;
      if (!outstanding.exists(t)) fail($sformatf("response with tag %0d not outstanding", t));
      o = outstanding[t];
      if (t == latency_tag) begin
        hit_latency = cycle - o.accept;
        latency_tag = -1;
      end
      if (o.r.wave == rel_fail_wave && sys_release(o.r) && !s_core_rsp_err)
        fail($sformatf("system release of wave %0d (tag %0d, op %0d) after a barrier error completed without one",
                       o.r.wave, t, o.r.op));
      if (wrong_type_load(o.r) && !s_core_rsp_err)
        fail($sformatf("load of memory type %0d to managed line %h (tag %0d) completed without an error",
                       o.r.mtype, o.r.addr, t));
      if (s_core_rsp_err) begin
        if (!err_all && o.r.wave != err_ok_wave && !(o.r.wave == rel_fail_wave && sys_release(o.r)) &&
            !wrong_type_load(o.r))
          fail($sformatf("error response for tag %0d", t));
        err_responses++;
        if (o.r.wave == rel_fail_wave && sys_release(o.r)) begin
          cancel_access(o);
          check_release(o, 1);
          rel_fail_responses++;
        end
      end else if (err_required && o.accept > fatal_cycle) begin
        fail($sformatf("request with tag %0d accepted after a fatal error completed without one", t));
      end
      if (!s_core_rsp_err) case (o.r.op)
        `THB_OP_LOAD:  check_load(o, s_core_rsp_data);
        `THB_OP_ATOMIC: begin
          automatic int n = o.r.amo_size ? 8 : 4;
          automatic int lane = o.r.addr[5:0];
          for (int b = 0; b < 64; b++) begin
            automatic
            byte unsigned
            exp = (b >= lane && b < lane + n) ? atom_old[o.atom_id][8*(b-lane)+:8] : 8'd0;
            if (s_core_rsp_data[8*b+:8] !== exp)
              fail($sformatf(
                   "atomic at %h lane %0d returned %02h, model %02h",
                   o.r.addr,
                   b,
                   s_core_rsp_data[8*b+:8],
                   exp
                   ));
          end
          if (o.r.sem[1] && o.r.scope != `THB_SCOPE_WG) check_release(o, 1);
        end
        `THB_OP_STORE: check_release(o, o.r.scope != `THB_SCOPE_WG);
        default: begin
          automatic bit [1:0] s = (o.r.sem == 0) ? 2'd3 : o.r.sem;
          if (s[1] && o.r.scope != `THB_SCOPE_WG) check_release(o, 1);
        end
      endcase
      if (o.blocking) begin
        wave_blocked[o.r.wave] = 0;
        // An acquire raises the floor of later loads
        if (o.r.op != `THB_OP_STORE && o.acq_seq > acq_seq[o.r.wave]) acq_seq[o.r.wave] = o.acq_seq;
      end
      wave_out[o.r.wave]--;
      outstanding.delete(t);
      tag_busy[t] = 0;
      responses++;
    end
  end

  // Driver: one request a cycle from an eligible wavefront
  creq_t cur_req;
  int    cur_tag;
  bit    rsp_throttle = 0;
  bit    rsp_hold = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      s_core_valid <= 0;
      s_core_rsp_ready <= 1;
    end else begin
      automatic bit sent = 0;
      if (s_core_valid && s_core_ready) begin
        accept(cur_req, cur_tag);
        if (cur_req.op == `THB_OP_LOAD && latency_tag == -2) latency_tag = cur_tag;
        void'(wave_q[cur_req.wave].pop_front());
        sent = 1;
      end
      if (!s_core_valid || sent) begin
        automatic bit found = 0;
        for (int k = 0; k < WAVES && !found; k++) begin
          automatic int w = (rr_wave + k) % WAVES;
          if (wave_q[w].size() != 0 && !wave_blocked[w]) begin
            automatic int t = free_tag();
            if (t >= 0) begin
              cur_req = wave_q[w][0];
              cur_tag = t;
              found = 1;
              rr_wave = w + 1;
              tag_busy[t] = has_response(cur_req);
            end
          end
        end
        s_core_valid <= found;
        if (found) begin
          s_core_op <= cur_req.op;
          s_core_scope <= cur_req.scope;
          s_core_sem <= cur_req.sem;
          s_core_mtype <= cur_req.mtype;
          s_core_wave <= 6'(cur_req.wave);
          s_core_tag <= 9'(cur_tag);
          s_core_addr <= cur_req.addr[39:0];
          s_core_mask <= cur_req.mask;
          s_core_wdata <= cur_req.wdata;
          s_core_amo_op <= cur_req.amo_op;
          s_core_amo_size <= cur_req.amo_size;
          s_core_amo_cmp <= cur_req.amo_cmp;
        end
      end
      s_core_rsp_ready <= rsp_hold ? 1'b0 : rsp_throttle ? ($urandom % 4 != 0) : 1'b1;
    end
  end

  // ===========================================================================
  // L2 model
  // ===========================================================================

  typedef struct {
    logic [REQ_W-1:0] pkt;
    longint arrive;
    longint ready_at;
  } l2req_t;

  typedef struct {
    bit ack;
    logic [RSP_W-1:0] beat;
    logic [ACK_W-1:0] ackd;
    longint ready_at;
  } l2rsp_t;

  l2req_t              req_q                [SLICES]  [$];
  logic   [  WD_W-1:0] wd_q                 [SLICES]  [$];
  l2rsp_t              rsp_q                [SLICES]  [$];
  l2rsp_t              ack_q                [SLICES]  [$];
  int                  req_credit_owed      [SLICES];
  int                  wd_credit_owed       [SLICES];
  longint              line_hold            [longint];
  bit                  managed_line         [longint];
  int                  max_delay = 8;
  bit     [SLICES-1:0] bar_err_slices = '0;
  int                  read_delay_extra = 0;
  int                  rsp_lock = -1;
  longint              perform_seq          [longint];
  int                  line_writes          [longint];
  int                  line_reads           [longint];
  bit     [BEAT_W-1:0] zb_expect            [   256];

  function automatic int beats_of(logic [REQ_W-1:0] p);
    logic [2:0] op = p[`THB_XREQ_OP_MSB:`THB_XREQ_OP_LSB];
    logic [1:0] size = p[`THB_XREQ_SIZE_MSB:`THB_XREQ_SIZE_LSB];
    if (op == `THB_XOP_ATOMIC) return 1;
    if (op != `THB_XOP_WRITE) return 0;
    return size == `THB_SIZE_256 ? 4 : size == `THB_SIZE_128 ? 2 : 1;
  endfunction

  function automatic bit [63:0] amo_apply(bit [3:0] op, bit size64, bit [63:0] old, bit [63:0] arg,
                                          bit [63:0] cmp);
    bit [63:0] r;
    bit [63:0] o = size64 ? old : {32'd0, old[31:0]};
    bit [63:0] a = size64 ? arg : {32'd0, arg[31:0]};
    bit signed [63:0] so = size64 ? old : {{32{old[31]}}, old[31:0]};
    bit signed [63:0] sa = size64 ? arg : {{32{arg[31]}}, arg[31:0]};
    case (op)
      0: r = o + a;
      1: r = o & a;
      2: r = o | a;
      3: r = o ^ a;
      4: r = (so < sa) ? o : a;
      5: r = (so > sa) ? o : a;
      6: r = (o < a) ? o : a;
      7: r = (o > a) ? o : a;
      8: r = a;
      default: r = (o == (size64 ? cmp : {32'd0, cmp[31:0]})) ? a : o;
    endcase
    return r;
  endfunction

  function automatic int reads_of(longint line);
    return line_reads.exists(line) ? line_reads[line] : 0;
  endfunction

  task automatic l2_perform(int s, logic [REQ_W-1:0] p);
    logic [2:0] op = p[`THB_XREQ_OP_MSB:`THB_XREQ_OP_LSB];
    logic [1:0] size = p[`THB_XREQ_SIZE_MSB:`THB_XREQ_SIZE_LSB];
    longint addr = p[`THB_XREQ_ADDR_MSB:`THB_XREQ_ADDR_LSB];
    bit unit = p[`THB_XREQ_UNIT];
    logic [6:0] index = p[`THB_XREQ_INDEX_MSB:`THB_XREQ_INDEX_LSB];
    int nb = beats_of(p);
    longint delay = $urandom % (max_delay + 1);
    longint line = addr >> 7;
    logic [1:0] mtype = p[`THB_XREQ_MTYPE_MSB:`THB_XREQ_MTYPE_LSB];
    bit wrong_type = !unit && managed_line.exists(line) && (mtype != `THB_MTYPE_AGENT);
    l2rsp_t r;
    if (line_hold.exists(line) && line_hold[line] > 0 && op != `THB_XOP_WRITE)
      delay += line_hold[line];
    if (op == `THB_XOP_READ) delay += read_delay_extra;
    r.ready_at = cycle + 2 + delay;
    r.ack = 0;
    r.ackd = '0;
    r.beat = '0;
    case (op)
      `THB_XOP_READ: begin
        int n = size == `THB_SIZE_256 ? 4 : size == `THB_SIZE_128 ? 2 : 1;
        longint base = (size == `THB_SIZE_32) ? {addr[39:5], 5'd0} : (addr & ~((64 * n) - 1));
        if (!unit) line_reads[line] = reads_of(line) + 1;
        for (int k = 0; k < n; k++) begin
          longint cbase = (size == `THB_SIZE_32) ? {addr[39:6], 6'd0} : base + 64 * k;
          bit [BEAT_W-1:0] d = '0;
          for (int b = 0; b < 64; b++) begin
            if (!wrong_type && (size != `THB_SIZE_32 || (b / 32) == addr[5]))
              d[8*b+:8] = mem_read(cbase + b);
          end
          r.beat = '0;
          r.beat[`THB_XRSP_DATA_MSB:`THB_XRSP_DATA_LSB] = d;
          r.beat[`THB_XRSP_ERR] = wrong_type;
          r.beat[`THB_XRSP_LAST] = (k == n - 1);
          r.beat[`THB_XRSP_BEAT_MSB:`THB_XRSP_BEAT_LSB] = 2'(cbase >> 6);
          r.beat[`THB_XRSP_UNIT] = unit;
          r.beat[`THB_XRSP_INDEX_MSB:`THB_XRSP_INDEX_LSB] = index;
          rsp_q[s].push_back(r);
          if (unit) zb_expect[{index[5:0], cbase[7:6]}] = d;
        end
      end
      `THB_XOP_WRITE: begin
        for (int k = 0; k < nb; k++) begin
          logic [WD_W-1:0] w = wd_q[s].pop_front();
          longint cbase = (size == `THB_SIZE_128 || size == `THB_SIZE_256) ? (addr & ~((64 * nb) - 1)) + 64 * k :
              {addr[39:6], 6'd0};
          if (w[`THB_XWD_POISON_MSB:`THB_XWD_POISON_LSB] != 0) poisoned_beats++;
          for (int b = 0; b < 64; b++) begin
            if (!w[`THB_XWD_MASK_LSB+b]) continue;
            if (wrong_type) mem_write(cbase + b, w[8*b+:8], 1, 0, mtype, 1);
            else if (w[`THB_XWD_POISON_LSB+b/8]) mem_write_poisoned(cbase + b, w[8*b+:8]);
            else mem_write(cbase + b, w[8*b+:8], !unit, 0, unit ? -1 : int'(mtype));
          end
          perform_seq[cbase>>7] = write_seq;
        end
        if (!unit) begin
          if (!line_writes.exists(addr >> 7)) line_writes[addr>>7] = 0;
          line_writes[addr>>7]++;
        end
        r.ack = 1;
        r.ackd[`THB_XACK_ERR] = wrong_type;
        r.ackd[`THB_XACK_UNIT] = unit;
        r.ackd[`THB_XACK_INDEX_MSB:`THB_XACK_INDEX_LSB] = index;
        ack_q[s].push_back(r);
      end
      `THB_XOP_ATOMIC: begin
        logic [WD_W-1:0] w = wd_q[s].pop_front();
        int n = p[`THB_XREQ_AMO_SIZE] ? 8 : 4;
        int lane = addr[5:0];
        bit [63:0] old = '0;
        bit [63:0] arg = '0;
        bit [63:0] nv;
        bit [BEAT_W-1:0] d = '0;
        int id;
        for (int b = 0; b < n; b++) begin
          if (unit == `THB_UNIT_L1 && pend.exists(
                  addr + b
              ) && pend[addr+b].size() != 0 && !pend[addr+b][0].atomic)
            fail($sformatf("atomic at %h performed ahead of an earlier store of the cluster", addr
                 ));
          old[8*b+:8] = mem_read(addr + b);
          arg[8*b+:8] = w[8*(lane+b)+:8];
        end
        nv = amo_apply(
            p[`THB_XREQ_AMO_OP_MSB:`THB_XREQ_AMO_OP_LSB],
            p[`THB_XREQ_AMO_SIZE],
            old,
            arg,
            p[`THB_XREQ_AMO_CMP_MSB:`THB_XREQ_AMO_CMP_LSB]
        );
        for (int b = 0; b < n; b++) mem_write(addr + b, nv[8*b+:8], 1, 1);
        perform_seq[addr>>7] = write_seq;
        id = atom_pending[addr].pop_front();
        atom_old[id] = old;
        for (int b = 0; b < n; b++) d[8*(lane+b)+:8] = old[8*b+:8];
        r.beat[`THB_XRSP_DATA_MSB:`THB_XRSP_DATA_LSB] = d;
        r.beat[`THB_XRSP_LAST] = 1;
        r.beat[`THB_XRSP_UNIT] = unit;
        r.beat[`THB_XRSP_INDEX_MSB:`THB_XRSP_INDEX_LSB] = index;
        rsp_q[s].push_back(r);
      end
      default: begin
        r.ack = 1;
        r.ackd[`THB_XACK_ERR] = (op == `THB_XOP_SYS_BARRIER) && bar_err_slices[s];
        r.ackd[`THB_XACK_UNIT] = unit;
        r.ackd[`THB_XACK_INDEX_MSB:`THB_XACK_INDEX_LSB] = index;
        ack_q[s].push_back(r);
      end
    endcase
  endtask

  // Requests and write beats
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SLICES; s++) begin
        req_q[s].delete();
        wd_q[s].delete();
        rsp_q[s].delete();
        ack_q[s].delete();
        req_credit_owed[s] = 0;
        wd_credit_owed[s]  = 0;
      end
      s_req_credit <= '0;
      s_wd_credit  <= '0;
      rsp_lock = -1;
    end else begin
      automatic logic [SLICES-1:0] rc = '0;
      automatic logic [SLICES-1:0] wc = '0;
      if (m_req_valid) begin
        l2req_t q;
        q.pkt = m_req_data;
        q.arrive = cycle;
        q.ready_at = 0;
        if (m_req_data[`THB_XREQ_OP_MSB:`THB_XREQ_OP_LSB] <= `THB_XOP_ATOMIC && thb_slice_of(
                m_req_data[`THB_XREQ_ADDR_MSB:`THB_XREQ_ADDR_LSB]
            ) != m_req_slice)
          fail("request sent to the wrong slice");
        if (req_q[m_req_slice].size() >= `THB_XREQ_QDEPTH) fail("request credit overrun");
        req_q[m_req_slice].push_back(q);
      end
      if (m_wd_valid) begin
        if (wd_q[m_wd_slice].size() >= `THB_XWD_QDEPTH) fail("write-data credit overrun");
        wd_q[m_wd_slice].push_back(m_wd_data);
      end
      for (int s = 0; s < SLICES; s++) begin
        if (req_q[s].size() != 0) begin
          automatic l2req_t h = req_q[s][0];
          automatic longint line = h.pkt[`THB_XREQ_ADDR_MSB:`THB_XREQ_ADDR_LSB] >> 7;
          if (h.ready_at == 0) begin
            req_q[s][0].ready_at = cycle + 1 + ($urandom % (max_delay + 1));
          end else if (cycle >= h.ready_at && wd_q[s].size() >= beats_of(
                  h.pkt
              ) && !(line_hold.exists(
                  line
              ) && line_hold[line] < 0)) begin
            wd_credit_owed[s] += beats_of(h.pkt);
            req_credit_owed[s]++;
            void'(req_q[s].pop_front());
            l2_perform(s, h.pkt);
          end
        end
        if (req_credit_owed[s] > 0) begin
          rc[s] = 1;
          req_credit_owed[s]--;
        end
        if (wd_credit_owed[s] > 0) begin
          wc[s] = 1;
          wd_credit_owed[s]--;
        end
      end
      s_req_credit <= rc;
      s_wd_credit  <= wc;
    end
  end

  // Responses, one beat a cycle, packets contiguous
  always @(posedge clk) begin
    if (!rst_n) begin
      s_rsp_valid <= 0;
    end else begin
      if (s_rsp_valid && s_rsp_ready) begin
        automatic l2rsp_t r = rsp_q[rsp_lock].pop_front();
        if (r.beat[`THB_XRSP_LAST]) rsp_lock = -1;
      end
      if (!s_rsp_valid || s_rsp_ready) begin
        automatic int pick = rsp_lock;
        if (pick < 0) begin
          automatic int start = $urandom % SLICES;
          for (int k = 0; k < SLICES; k++) begin
            automatic int s = (start + k) % SLICES;
            if (pick < 0 && rsp_q[s].size() != 0 && cycle >= rsp_q[s][0].ready_at) pick = s;
          end
        end
        if (pick >= 0 && rsp_q[pick].size() != 0 && cycle >= rsp_q[pick][0].ready_at) begin
          rsp_lock = pick;
          s_rsp_valid <= 1;
          s_rsp_data  <= rsp_q[pick][0].beat;
        end else begin
          s_rsp_valid <= 0;
        end
      end
    end
  end

  int ack_src = -1;
  always @(posedge clk) begin
    if (!rst_n) begin
      s_ack_valid <= 0;
      ack_src = -1;
    end else begin
      if (s_ack_valid && s_ack_ready) begin
        void'(ack_q[ack_src].pop_front());
        ack_src = -1;
      end
      if (!s_ack_valid || s_ack_ready) begin
        automatic int start = $urandom % SLICES;
        automatic int pick = -1;
        for (int k = 0; k < SLICES; k++) begin
          automatic int s = (start + k) % SLICES;
          if (pick < 0 && ack_q[s].size() != 0 && cycle >= ack_q[s][0].ready_at) pick = s;
        end
        s_ack_valid <= (pick >= 0);
        if (pick >= 0) begin
          ack_src = pick;
          s_ack_data <= ack_q[pick][0].ackd;
        end
      end
    end
  end

  // ===========================================================================
  // Depth back-end model
  // ===========================================================================

  typedef struct {
    bit write;
    bit [1:0] size;
    longint addr;
    int tag;
  } zreq_t;

  zreq_t               zb_q         [ $];
  bit     [BEAT_W-1:0] zb_wbeats    [ $];
  bit     [      63:0] zb_wstrbs    [ $];
  bit                  zb_wlasts    [ $];
  bit                  zb_tag_busy  [64];
  int                  zb_beats_left[64];
  longint              zb_done = 0;

  task automatic zb_issue(bit write, bit [1:0] size, longint addr);
    zreq_t z;
    int n = size == `THB_SIZE_256 ? 4 : size == `THB_SIZE_128 ? 2 : 1;
    z.write = write;
    z.size  = size;
    z.addr  = addr;
    z.tag   = -1;
    for (int t = 0; t < 64 && z.tag < 0; t++) if (!zb_tag_busy[t]) z.tag = t;
    if (z.tag < 0) return;
    zb_tag_busy[z.tag]   = 1;
    zb_beats_left[z.tag] = write ? 1 : n;
    zb_q.push_back(z);
    if (write) begin
      for (int k = 0; k < n; k++) begin
        bit [BEAT_W-1:0] d;
        bit [63:0] m = '1;
        for (int b = 0; b < 64; b++) d[8*b+:8] = 8'($urandom);
        if (size == `THB_SIZE_32) m = addr[5] ? {32'hffffffff, 32'd0} : {32'd0, 32'hffffffff};
        zb_wbeats.push_back(d);
        zb_wstrbs.push_back(m);
        zb_wlasts.push_back(k == n - 1);
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      s_zb_valid <= 0;
      s_zb_wvalid <= 0;
      s_zb_rsp_ready <= 1;
    end else begin
      if (s_zb_valid && s_zb_ready) void'(zb_q.pop_front());
      if (s_zb_wvalid && s_zb_wready) begin
        void'(zb_wbeats.pop_front());
        void'(zb_wstrbs.pop_front());
        void'(zb_wlasts.pop_front());
      end
      s_zb_valid <= (zb_q.size() != 0) && !(s_zb_valid && s_zb_ready && zb_q.size() == 0);
      if (zb_q.size() != 0) begin
        s_zb_write <= zb_q[0].write;
        s_zb_size  <= zb_q[0].size;
        s_zb_addr  <= zb_q[0].addr[39:0];
        s_zb_tag   <= 6'(zb_q[0].tag);
      end
      s_zb_wvalid <= (zb_wbeats.size() != 0);
      if (zb_wbeats.size() != 0) begin
        s_zb_wdata <= zb_wbeats[0];
        s_zb_wstrb <= zb_wstrbs[0];
        s_zb_wlast <= zb_wlasts[0];
      end
      s_zb_rsp_ready <= ($urandom % 3 != 0);
      if (s_zb_rsp_valid && s_zb_rsp_ready) begin
        automatic int t = s_zb_rsp_tag;
        automatic bit [BEAT_W-1:0] exp_beat = zb_expect[{s_zb_rsp_tag, s_zb_rsp_beat}];
        if (!zb_tag_busy[t]) fail($sformatf("back-end response for idle tag %0d", t));
        if (!s_zb_rsp_write && s_zb_rsp_data !== exp_beat)
          fail($sformatf(
               "back-end read tag %0d beat %0d data differs from the L2 model", t, s_zb_rsp_beat));
        zb_beats_left[t]--;
        if (zb_beats_left[t] == 0) begin
          zb_tag_busy[t] = 0;
          zb_done++;
        end
      end
    end
  end

  // ===========================================================================
  // Events
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n && m_evt_valid) begin
      events_seen++;
      last_event = m_evt_data;
      event_log.push_back(m_evt_data);
      case (m_evt_data[`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB])
        `THB_EVT_L1_TAG:  events_tag++;
        `THB_EVT_L1_DATA: events_data++;
        `THB_EVT_TRANSIT: events_transit++;
        `THB_EVT_FATAL: begin
          events_fatal++;
          if (err_all && !err_required) begin
            err_required = 1;
            fatal_cycle  = cycle;
          end
        end
        default: fail("L1 event of an unknown source");
      endcase
      if (m_evt_data[`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB] <= `THB_EVT_L1_DATA &&
          m_evt_data[`THB_EVT_SEV] != `THB_EVT_SEV_CORRECTED)
        fail("L1 parity event not corrected");
    end
  end

  // Trace for debugging, enabled with +trace
  bit trace_on = 0;
  initial trace_on = $test$plusargs("trace");
  always @(posedge clk) begin
    if (trace_on && rst_n) begin
      if (s_core_valid && s_core_ready)
        $display(
            "%0d core accept op %0d wave %0d tag %0d addr %h",
            cycle,
            s_core_op,
            s_core_wave,
            s_core_tag,
            s_core_addr
        );
      if (m_req_valid)
        $display(
            "%0d xreq slice %0d op %0d addr %h index %0d",
            cycle,
            m_req_slice,
            m_req_data[2:0],
            m_req_data[`THB_XREQ_ADDR_MSB:`THB_XREQ_ADDR_LSB],
            m_req_data[`THB_XREQ_INDEX_MSB:`THB_XREQ_INDEX_LSB]
        );
      if (m_wd_valid) $display("%0d xwd slice %0d", cycle, m_wd_slice);
      if (s_rsp_valid && s_rsp_ready)
        $display(
            "%0d xrsp index %0d beat %0d last %0d",
            cycle,
            s_rsp_data[`THB_XRSP_INDEX_MSB:`THB_XRSP_INDEX_LSB],
            s_rsp_data[`THB_XRSP_BEAT_MSB:`THB_XRSP_BEAT_LSB],
            s_rsp_data[`THB_XRSP_LAST]
        );
      if (s_ack_valid && s_ack_ready) $display("%0d xack index %0d", cycle, s_ack_data[8:2]);
      if (s_core_rsp_valid && s_core_rsp_ready)
        $display("%0d core rsp tag %0d", cycle, s_core_rsp_tag);
      if (dut.u_pipe.d_valid)
        $display(
            "%0d D fill %0d replay %0d hit %b miss %0d alloc %0d merge %0d tag %0d",
            cycle,
            dut.u_pipe.d_fill,
            dut.u_pipe.replay,
            dut.u_pipe.d_hit,
            dut.u_pipe.load_miss,
            dut.u_pipe.load_alloc,
            dut.u_pipe.load_merge,
            dut.u_pipe.d_tag
        );
      if (dut.u_mshr.ans_valid)
        $display(
            "%0d answer entry %h mshr %0d slot %0d count %0d",
            cycle,
            dut.u_mshr.ans_entry,
            dut.u_mshr.ans_mshr_reg,
            dut.u_mshr.ans_slot_reg,
            dut.u_mshr.ans_count_reg
        );
      if (dut.u_back.u_scope.batch_start || dut.u_back.u_scope.batch_done)
        $display(
            "%0d batch start %0d done %0d wr %0d %0d ld %0d %0d",
            cycle,
            dut.u_back.u_scope.batch_start,
            dut.u_back.u_scope.batch_done,
            dut.u_back.u_scope.wr_count_reg[0],
            dut.u_back.u_scope.wr_count_reg[1],
            dut.u_back.u_scope.ld_count_reg[0],
            dut.u_back.u_scope.ld_count_reg[1]
        );
      if (dut.u_mshr.beat_valid)
        $display(
            "%0d beat take %0d idx %0d target %0d filling %b free %b st0 %0d st1 %0d m0 %0d m1 %0d",
            cycle,
            dut.u_mshr.beat_take,
            dut.u_mshr.beat_index,
            dut.u_mshr.fill_target,
            dut.u_mshr.buf_filling,
            dut.u_mshr.buf_free,
            dut.u_mshr.buf_state_reg[0],
            dut.u_mshr.buf_state_reg[1],
            dut.u_mshr.buf_mshr_reg[0],
            dut.u_mshr.buf_mshr_reg[1]
        );
      if (dut.u_mshr.alloc_en)
        $display("%0d alloc mshr %0d entry %h", cycle, dut.u_mshr.free_index, dut.u_mshr.entry);
    end
  end

  // Reached limits, printed at the end
  int max_mshrs = 0;
  int max_merged = 0;
  int max_wcb = 0;
  longint replays = 0;
  longint merge_reads = 0;
  longint merge_bypasses = 0;
  longint flips = 0;
  longint releases = 0;
  always @(posedge clk) begin
    if (rst_n && init_done) begin
      automatic int n = $countones(dut.u_mshr.valid_reg);
      automatic int m = $countones(dut.u_back.u_wcb.valid_reg);
      if (n > max_mshrs) max_mshrs = n;
      if (m > max_wcb) max_wcb = m;
      if (dut.u_mshr.ans_state_reg == 3 && int'(dut.u_mshr.ans_count_reg) > max_merged)
        max_merged = dut.u_mshr.ans_count_reg;
      if (dut.u_pipe.replay) replays++;
      if (dut.u_back.u_wcb.merge_read && dut.u_back.u_wcb.write_en) merge_reads++;
      if (dut.u_back.u_wcb.bypass_valid_reg) merge_bypasses++;
      if (dut.u_back.u_scope.flip) flips++;
      if (dut.u_back.u_scope.batch_start) releases++;
    end
  end

  // No port takes a transfer before the valid walk ends
  always @(posedge clk) begin
    if (!init_done && (s_core_ready || s_zb_ready || s_zb_wready))
      fail("port ready before init_done");
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: case %s hung at cycle %0d", test_case, cycle);
  end

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  // Line addresses: slice and set chosen, tag spread by k
  function automatic longint line_addr(int set, int k);
    longint a = (longint'(k + 1) << 12) | (longint'(set) << 7);
    return a;
  endfunction

  function automatic creq_t mk(bit [1:0] op, int wave, longint addr);
    creq_t r;
    r.op = op;
    r.scope = `THB_SCOPE_AGENT;
    r.sem = `THB_SEM_NONE;
    r.mtype = `THB_MTYPE_AGENT;
    r.wave = wave;
    r.addr = addr;
    r.mask = '1;
    r.wdata = '0;
    r.amo_op = 0;
    r.amo_size = 0;
    r.amo_cmp = 0;
    return r;
  endfunction

  task automatic load(int wave, longint addr, bit [1:0] scope = `THB_SCOPE_AGENT,
                      bit [1:0] sem = `THB_SEM_NONE, bit [1:0] mtype = `THB_MTYPE_AGENT);
    creq_t r = mk(`THB_OP_LOAD, wave, addr);
    r.scope = scope;
    r.sem   = sem;
    r.mtype = mtype;
    wave_q[wave].push_back(r);
  endtask

  task automatic store(int wave, longint addr, bit [63:0] mask = '1, bit [1:0] sem = `THB_SEM_NONE,
                       bit [1:0] scope = `THB_SCOPE_AGENT, bit [1:0] mtype = `THB_MTYPE_AGENT);
    creq_t r = mk(`THB_OP_STORE, wave, addr);
    r.mask  = mask;
    r.sem   = sem;
    r.scope = scope;
    r.mtype = mtype;
    for (int b = 0; b < 64; b++) r.wdata[8*b+:8] = next_store_val(addr + b);
    wave_q[wave].push_back(r);
  endtask

  task automatic atomic(int wave, longint addr, bit [3:0] amo_op, bit [63:0] arg,
                        bit [1:0] sem = `THB_SEM_NONE, bit [1:0] scope = `THB_SCOPE_AGENT,
                        bit [1:0] mtype = `THB_MTYPE_AGENT, bit size64 = 0);
    creq_t r = mk(`THB_OP_ATOMIC, wave, addr);
    r.amo_op = amo_op;
    r.amo_size = size64;
    r.sem = sem;
    r.scope = scope;
    r.mtype = mtype;
    r.mask = '0;
    for (int b = 0; b < (size64 ? 8 : 4); b++) begin
      r.wdata[8*(addr[5:0]+b)+:8] = arg[8*b+:8];
      r.mask[addr[5:0]+b] = 1;
    end
    r.amo_cmp = arg;
    wave_q[wave].push_back(r);
  endtask

  task automatic fence(int wave, bit [1:0] scope, bit [1:0] sem, longint addr = 0);
    creq_t r = mk(`THB_OP_FENCE, wave, addr);
    r.scope = scope;
    r.sem   = sem;
    wave_q[wave].push_back(r);
  endtask

  // Another agent's write performed at the L2 model
  task automatic ext_write(longint addr, byte unsigned v);
    mem_write(addr, v, 0, 0);
  endtask

  function automatic bit idle();
    for (int w = 0; w < WAVES; w++) if (wave_q[w].size() != 0) return 0;
    for (int t = 0; t < 64; t++) if (zb_tag_busy[t]) return 0;
    return outstanding.size() == 0 && !s_core_valid && zb_q.size() == 0 && zb_wbeats.size() == 0;
  endfunction

  task automatic drain(string name);
    longint start = cycle;
    while (!idle()) begin
      @(posedge clk);
      if (cycle - start > DRAIN_LIMIT) begin
        foreach (outstanding[t])
        $display(
            "  outstanding tag %0d wave %0d op %0d addr %h",
            t,
            outstanding[t].r.wave,
            outstanding[t].r.op,
            outstanding[t].r.addr
        );
        fail($sformatf("drain of %s did not finish", name));
      end
    end
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic do_reset();
    rst_n = 0;
    wait_cycles(3);
    outstanding.delete();
    foreach (tag_busy[t]) tag_busy[t] = 0;
    for (int w = 0; w < WAVES; w++) begin
      wave_q[w].delete();
      wave_blocked[w] = 0;
      wave_out[w] = 0;
    end
    pend.delete();
    atom_pending.delete();
    own_floor.delete();
    last_wr.delete();
    zb_q.delete();
    zb_wbeats.delete();
    zb_wstrbs.delete();
    zb_wlasts.delete();
    foreach (zb_tag_busy[t]) zb_tag_busy[t] = 0;
    reset_seq = write_seq;
    @(negedge clk);
    rst_n = 1;
  endtask

  task automatic wait_init();
    longint start = cycle;
    while (!init_done) @(posedge clk);
    if (cycle - start > 1024) fail("init_done later than 1,024 cycles");
  endtask

  // Backdoor access to the arrays
  `define L1A_WAY(w) dut.u_array.gen_way[w]
  `include "thb_l1_array_backdoor.svh"
  `undef L1A_WAY

  function automatic int find_way(longint addr);
    int set = addr[11:7];
    for (int w = 0; w < 8; w++) begin
      logic [28:0] t = tag_peek(w, set);
      if (t[27:0] == addr[39:12] && dut.u_array.valid_reg[set][w]) return w;
    end
    return -1;
  endfunction

  task automatic flip_tag(int w, int set, int bitpos);
    logic [28:0] t = tag_peek(w, set);
    t[bitpos] = !t[bitpos];
    tag_poke(w, set, t);
  endtask

  task automatic flip_data(int w, int row, int bitpos);
    logic [575:0] d = data_peek(w, row);
    d[bitpos] = !d[bitpos];
    data_poke(w, row, d);
  endtask

  // One corrected event of the source, line and way, and one refetch
  task automatic check_parity_action(string what, longint addr, int source, int w,
                                     longint events_before, int reads_before);
    logic [`THB_EVT_W-1:0] e = last_event;
    int refetches;
    if (events_seen != events_before + 1) begin
      fail($sformatf("%s: %0d events, expected one", what, events_seen - events_before));
      return;
    end
    if (e[`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB] != 4'(source)) fail({what, ": wrong event source"});
    if (e[`THB_EVT_ADDR_MSB:`THB_EVT_ADDR_LSB] != 40'({addr[39:7], 7'd0}))
      fail({what, ": wrong event address"});
    if (e[`THB_EVT_SYN_MSB:`THB_EVT_SYN_LSB] != 8'(1 << w)) fail({what, ": wrong event way"});
    refetches = reads_of(addr >> 7) - reads_before;
    if (refetches != 1) fail($sformatf("%s: %0d reads of the line, expected one", what, refetches));
  endtask

  // ===========================================================================
  // Cases
  // ===========================================================================


  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------

  // Two lines in different slices
  longint X_LINE;
  longint F_LINE;

  function automatic void pick_xf(int set_x, int set_f);
    X_LINE = line_addr(set_x, 3);
    F_LINE = line_addr(set_f, 5);
    for (int k = 5; k < 40 && thb_slice_of(F_LINE) == thb_slice_of(X_LINE); k++)
    F_LINE = line_addr(set_f, k);
  endfunction

  function automatic bit performed(longint line);
    return perform_seq.exists(line >> 7);
  endfunction

  task automatic case_latency();
    longint a = line_addr(1, 1);
    test_case = "hit and miss, hit latency";
    load(0, a);
    drain(test_case);
    wait_cycles(10);
    latency_tag = -2;
    load(0, a);
    drain(test_case);
    if (hit_latency < 0) fail("hit latency not measured");
    if (hit_latency > HIT_LIMIT)
      fail($sformatf("hit latency %0d over %0d cycles", hit_latency, HIT_LIMIT));
    // Misses to eight ways of one set, then hits on all of them
    for (int k = 0; k < 10; k++) load(k % 4, line_addr(2, k));
    drain(test_case);
    for (int k = 0; k < 10; k++) load(k % 4, line_addr(2, k) + 64);
    drain(test_case);
  endtask

  task automatic case_merge();
    longint a = line_addr(3, 2);
    test_case = "merges up to eight";
    line_hold[a>>7] = -1;
    for (int k = 0; k < 11; k++) load(k, a + (k % 2) * 64);
    wait_cycles(80);
    line_hold.delete(a >> 7);
    drain(test_case);
  endtask

  task automatic case_mshr_full();
    test_case = "MSHRs full";
    read_delay_extra = 150;
    for (int k = 0; k < 72; k++) load(k % 16, line_addr(k % 32, 20 + k / 32));
    drain(test_case);
    read_delay_extra = 0;
  endtask

  // Partial stores of four wavefronts merged into one chunk of a line that
  // misses, sent by releases and read back from the L2 model
  task automatic case_wcb_merge();
    longint a = line_addr(21, 50);
    test_case = "WCB merges into one chunk";
    for (int k = 0; k < 8; k++) store(k % 4, a, 64'hff << (8 * k));
    store(0, a + 64, 64'h0000_ffff_0000_ffff);
    store(1, a + 64, 64'h00ff_0000_00ff_0000);
    for (int w = 0; w < 4; w++) fence(w, `THB_SCOPE_AGENT, `THB_SEM_REL);
    drain(test_case);
    load(4, a);
    load(5, a + 64);
    drain(test_case);
  endtask

  task automatic case_wcb_full();
    test_case = "WCB full, oldest entry sent";
    cfg_wcb_idle = 16'hffff;
    for (int k = 0; k < 20; k++)
      store(k % 4, line_addr(k % 32, 30 + k / 32), 64'h00000000_0000ffff << (k % 4) * 16);
    drain(test_case);
    wait_cycles(200);
    if (!performed(line_addr(0, 30)))
      fail("oldest WCB entry was not sent when a new one was needed");
    fence(0, `THB_SCOPE_AGENT, `THB_SEM_REL);
    drain(test_case);
  endtask

  task automatic case_wcb_send();
    longint a;
    test_case = "WCB sent when full";
    cfg_wcb_idle = 16'hffff;
    a = line_addr(4, 40);
    store(0, a);
    store(1, a + 64);
    drain(test_case);
    wait_cycles(30);
    if (!performed(a)) fail("full WCB entry was not sent");

    test_case = "WCB sent after idle time";
    cfg_wcb_idle = 16'd20;
    a = line_addr(5, 40);
    store(0, a, 64'hff);
    drain(test_case);
    wait_cycles(60);
    if (!performed(a)) fail("idle WCB entry was not sent");

    test_case = "WCB sent at once with idle time 0";
    cfg_wcb_idle = 16'd0;
    a = line_addr(6, 40);
    store(0, a, 64'hff00);
    drain(test_case);
    wait_cycles(25);
    if (!performed(a)) fail("WCB entry was not sent at once");

    test_case = "WCB sent ahead of a load miss";
    cfg_wcb_idle = 16'hffff;
    a = line_addr(7, 40);
    store(2, a, 64'hf0f0);
    load(2, a);
    drain(test_case);
    if (!performed(a)) fail("WCB entry was not sent ahead of the load miss");

    test_case = "WCB sent by a release";
    a = line_addr(8, 40);
    store(3, a + 64, 64'h0f0f);
    fence(3, `THB_SCOPE_AGENT, `THB_SEM_REL);
    drain(test_case);
    if (!performed(a)) fail("WCB entry was not sent by the release");
    cfg_wcb_idle = 16'd64;
  endtask

  // Two stores inside the idle time, so one write
  task automatic case_wcb_idle_hold();
    longint a = line_addr(30, 60);
    test_case = "l1_wcb_idle_hold: WCB entry held for its idle time";
    cfg_wcb_idle = 16'd100;
    store(0, a, 64'h00ff);
    drain(test_case);
    wait_cycles(30);
    store(1, a, 64'hff00);
    drain(test_case);
    wait_cycles(40);
    if (performed(a)) fail("WCB entry sent before its idle time");

    wait_cycles(150);
    if (!performed(a)) fail("idle WCB entry was not sent");
    if (line_writes[a>>7] != 1)
      fail($sformatf("two stores within the idle time took %0d writes, not one", line_writes[a>>7]));
    cfg_wcb_idle = 16'd64;
  endtask

  // Load, store, load of one line with the first fill delayed
  task automatic case_same_line();
    longint a = line_addr(9, 41);
    test_case = "scope_noinstall_merge: load, store, load with the first fill delayed";
    cfg_wcb_idle = 16'hffff;
    line_hold[a>>7] = 60;
    load(1, a);
    wait_cycles(12);
    store(0, a, 64'h00ff);
    load(0, a);
    drain(test_case);
    line_hold.delete(a >> 7);
    load(2, a);
    load(0, a);
    drain(test_case);
    cfg_wcb_idle = 16'd64;
  endtask

  task automatic case_store_atomic();
    longint a = line_addr(10, 42);
    test_case = "store then atomic on one line";
    cfg_wcb_idle = 16'hffff;
    load(0, a);
    drain(test_case);
    store(0, a, 64'hff);
    atomic(0, a, `THB_AMO_ADD, 64'd5);
    load(0, a);
    atomic(1, a + 8, `THB_AMO_SWAP, 64'h1122334455667788, `THB_SEM_NONE, `THB_SCOPE_AGENT,
           `THB_MTYPE_AGENT, 1);
    atomic(1, a + 16, `THB_AMO_CAS, 64'h0, `THB_SEM_NONE, `THB_SCOPE_AGENT, `THB_MTYPE_AGENT, 0);
    load(1, a);
    drain(test_case);
    cfg_wcb_idle = 16'd64;
  endtask

  // ===========================================================================
  // Two memory types on one line
  // ===========================================================================

  // Every byte of a chunk at the L2 model against the bytes expected
  task automatic check_chunk(longint a, byte unsigned expect_bytes[64]);
    for (int b = 0; b < 64; b++) begin
      if (mem_read(a + b) != expect_bytes[b])
        fail($sformatf("byte %0d of %h is %02h at the L2 model, expected %02h", b, a,
                       mem_read(a + b), expect_bytes[b]));
    end
  endtask

  // Bytes of a queued store over the expected chunk
  function automatic void expect_store(int wave, ref byte unsigned expect_bytes[64]);
    creq_t r = wave_q[wave][wave_q[wave].size()-1];
    for (int b = 0; b < 64; b++) if (r.mask[b]) expect_bytes[b] = r.wdata[8*b+:8];
  endfunction

  // A system-coherent store, then an agent-coherent one of another wavefront
  // in the next cycle, to one chunk of a managed line. Only the agent store
  // may change the line.
  task automatic case_mtype_wcb_agent_second();
    longint a = line_addr(15, 80) + 64;
    byte unsigned expect_bytes[64];
    test_case = "l1_mtype_wcb_agent_second: system-coherent store, then agent-coherent store";
    cfg_wcb_idle = 16'hffff;
    managed_line[a>>7] = 1;
    for (int b = 0; b < 64; b++) expect_bytes[b] = mem_read(a + b);
    @(negedge clk);
    rr_wave = 0;
    store(0, a, '1, `THB_SEM_NONE, `THB_SCOPE_SYSTEM, `THB_MTYPE_SYSTEM);
    store(1, a, 64'h0b0d1e600b27d1f0);
    expect_store(1, expect_bytes);
    fence(0, `THB_SCOPE_AGENT, `THB_SEM_REL);
    fence(1, `THB_SCOPE_AGENT, `THB_SEM_REL);
    drain(test_case);
    check_chunk(a, expect_bytes);
    cfg_wcb_idle = 16'd64;
  endtask

  // An agent-coherent store, then a system-coherent one of the same
  // wavefront, to one chunk of a managed line. The second changes nothing.
  task automatic case_mtype_wcb_agent_first();
    longint a = line_addr(16, 81);
    byte unsigned expect_bytes[64];
    test_case = "l1_mtype_wcb_agent_first: agent-coherent store, then system-coherent store";
    cfg_wcb_idle = 16'hffff;
    managed_line[a>>7] = 1;
    for (int b = 0; b < 64; b++) expect_bytes[b] = mem_read(a + b);
    store(2, a, 64'h00ff_00ff_f0f0_0f0f);
    expect_store(2, expect_bytes);
    store(2, a, '1, `THB_SEM_NONE, `THB_SCOPE_SYSTEM, `THB_MTYPE_SYSTEM);
    fence(2, `THB_SCOPE_AGENT, `THB_SEM_REL);
    drain(test_case);
    check_chunk(a, expect_bytes);
    cfg_wcb_idle = 16'd64;
  endtask

  // An agent-coherent store, a system-coherent store to the same chunk and a
  // system release of the wavefront. Both stores reach the L2 model with
  // their own types before the release responds.
  task automatic case_mtype_wcb_system_release();
    longint a = line_addr(17, 82);
    byte unsigned expect_bytes[64];
    test_case = "l1_mtype_wcb_system_release: system-coherent store after an agent-coherent entry";
    cfg_wcb_idle = 16'hffff;
    for (int b = 0; b < 64; b++) expect_bytes[b] = mem_read(a + b);
    store(3, a, 64'h0000_00ff_ff00_ff00);
    expect_store(3, expect_bytes);
    store(3, a, 64'h00ff_ff00_0000_ffff, `THB_SEM_NONE, `THB_SCOPE_SYSTEM, `THB_MTYPE_SYSTEM);
    expect_store(3, expect_bytes);
    fence(3, `THB_SCOPE_SYSTEM, `THB_SEM_REL);
    drain(test_case);
    check_chunk(a, expect_bytes);
    cfg_wcb_idle = 16'd64;
  endtask

  // Two loads of a managed line, one of them system-coherent, the second
  // accepted while the first one's read is held at the L2 model. The
  // system-coherent load completes with an error and the agent-coherent load
  // with the data.
  task automatic case_mtype_mshr(bit agent_first);
    longint a = line_addr(agent_first ? 19 : 18, agent_first ? 84 : 83);
    longint start;
    bit [1:0] first_type = agent_first ? `THB_MTYPE_AGENT : `THB_MTYPE_SYSTEM;
    bit [1:0] second_type = agent_first ? `THB_MTYPE_SYSTEM : `THB_MTYPE_AGENT;
    test_case = agent_first ? "l1_mtype_mshr_agent_first: agent-coherent load, then system-coherent load" :
        "l1_mtype_mshr_agent_second: system-coherent load, then agent-coherent load";
    managed_line[a>>7] = 1;
    fence(0, `THB_SCOPE_AGENT, `THB_SEM_ACQ);
    drain(test_case);
    line_hold[a>>7] = -1;
    load(0, a, `THB_SCOPE_AGENT, `THB_SEM_NONE, first_type);
    load(0, a, `THB_SCOPE_AGENT, `THB_SEM_NONE, second_type);
    start = cycle;
    while (wave_q[0].size() != 0) begin
      @(posedge clk);
      if (cycle - start > DRAIN_LIMIT) fail("two loads were not accepted");
    end
    wait_cycles(20);
    line_hold.delete(a >> 7);
    drain(test_case);
  endtask

  task automatic case_parity();
    longint a = line_addr(11, 43);
    longint b = line_addr(12, 43);
    longint c = line_addr(14, 43);
    longint d = line_addr(15, 43);
    longint e = line_addr(15, 44);
    longint events_before;
    int reads_before;
    int w;
    int w_other;

    // Tag bit of a resident line
    test_case = "tag parity error";
    load(0, a);
    drain(test_case);
    wait_cycles(10);
    w = find_way(a);
    if (w < 0) fail("line not installed");
    flip_tag(w, a[11:7], 3);
    events_before = events_seen;
    reads_before  = reads_of(a >> 7);
    load(0, a);
    drain(test_case);
    check_parity_action(test_case, a, `THB_EVT_L1_TAG, w, events_before, reads_before);
    wait_cycles(10);
    if (find_way(a) < 0) fail("tag parity error: line not installed again");
    events_before = events_seen;
    reads_before  = reads_of(a >> 7);
    load(1, a);
    drain(test_case);
    if (events_seen != events_before || reads_of(a >> 7) != reads_before)
      fail("tag parity error: refetched line does not hit");

    // Data bit of the chunk read
    test_case = "data parity error";
    load(0, b + 64);
    drain(test_case);
    wait_cycles(10);
    w = find_way(b);
    if (w < 0) fail("line not installed");
    flip_data(w, {b[11:7], 1'b1}, 100);
    events_before = events_seen;
    reads_before  = reads_of(b >> 7);
    load(0, b);
    drain(test_case);
    if (events_seen != events_before || reads_of(b >> 7) != reads_before)
      fail("data parity error in the other chunk was seen");
    load(2, b + 64);
    drain(test_case);
    check_parity_action(test_case, b, `THB_EVT_L1_DATA, w, events_before, reads_before);
    wait_cycles(10);
    events_before = events_seen;
    reads_before  = reads_of(b >> 7);
    load(3, b + 64);
    drain(test_case);
    if (events_seen != events_before || reads_of(b >> 7) != reads_before)
      fail("data parity error: refetched line does not hit");

    // Store hit on a chunk with a parity bit flipped: no array write, the
    // line is dropped and a later load reads the store back from the L2
    test_case = "store over a data parity error";
    load(0, c);
    drain(test_case);
    wait_cycles(10);
    w = find_way(c);
    if (w < 0) fail("line not installed");
    flip_data(w, {c[11:7], 1'b0}, 512 + 5);
    events_before = events_seen;
    reads_before  = reads_of(c >> 7);
    store(4, c, 64'h0000_0000_0000_00F0);
    drain(test_case);
    wait_cycles(20);
    if (find_way(c) >= 0) fail("store over a data parity error: line still valid");
    load(4, c);
    drain(test_case);
    check_parity_action(test_case, c, `THB_EVT_L1_DATA, w, events_before, reads_before);

    // Tag error in one way and data error in the hit way, in one access: a
    // tag event, then a data event, and one refetch
    test_case = "tag and data parity errors in one access";
    load(0, d);
    load(1, e);
    drain(test_case);
    wait_cycles(10);
    w = find_way(d);
    w_other = find_way(e);
    if (w < 0 || w_other < 0) fail("lines not installed");
    flip_tag(w_other, e[11:7], 9);
    flip_data(w, {d[11:7], 1'b0}, 40);
    event_log.delete();
    events_before = events_seen;
    reads_before  = reads_of(d >> 7);
    load(2, d);
    drain(test_case);
    if (event_log.size() != 2) fail($sformatf("%0d events, expected two", event_log.size()));
    check_event(event_log[0], `THB_EVT_L1_TAG, d, w_other);
    check_event(event_log[1], `THB_EVT_L1_DATA, d, w);
    if (reads_of(d >> 7) != reads_before + 1) fail("line not refetched once");
    // The refetch of d may take the freed way again
    if (dut.u_array.valid_reg[e[11:7]][w_other] && find_way(d) != w_other)
      fail("way with the tag error still valid");
  endtask

  // Fences whose ignored address field names the set of a line with a bad
  // tag: no event and no invalidation, then the line's own load reports it
  task automatic case_fence_parity();
    longint a = line_addr(17, 43);
    longint f = line_addr(17, 61);
    longint events_before;
    int reads_before;
    int w;

    test_case = "fence over a tag parity error";
    load(0, a);
    drain(test_case);
    wait_cycles(10);
    w = find_way(a);
    if (w < 0) fail("line not installed");
    flip_tag(w, a[11:7], 5);
    events_before = events_seen;
    reads_before  = reads_of(a >> 7);
    fence(1, `THB_SCOPE_WG, `THB_SEM_ACQ_REL, f);
    fence(2, `THB_SCOPE_AGENT, `THB_SEM_REL, f + 64);
    fence(3, `THB_SCOPE_WG, `THB_SEM_NONE, a);
    drain(test_case);
    wait_cycles(10);
    if (events_seen != events_before)
      fail($sformatf("%s: %0d events from fences, expected none", test_case,
                     events_seen - events_before));
    if (!dut.u_array.valid_reg[a[11:7]][w]) fail({test_case, ": a fence dropped the way"});
    load(0, a);
    drain(test_case);
    check_parity_action(test_case, a, `THB_EVT_L1_TAG, w, events_before, reads_before);
  endtask

  function automatic void check_event(logic [`THB_EVT_W-1:0] e, int source, longint addr, int w);
    if (e[`THB_EVT_SEV] != `THB_EVT_SEV_CORRECTED) $fatal(1, "%s: event not corrected", test_case);
    if (e[`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB] != 4'(source))
      $fatal(1, "%s: wrong event source", test_case);
    if (e[`THB_EVT_ADDR_MSB:`THB_EVT_ADDR_LSB] != 40'({addr[39:7], 7'd0}))
      $fatal(1, "%s: wrong event address", test_case);
    if (e[`THB_EVT_SYN_MSB:`THB_EVT_SYN_LSB] != 8'(1 << w))
      $fatal(1, "%s: wrong event way", test_case);
  endfunction

  task automatic case_acquire_fills();
    longint a = line_addr(13, 44);
    test_case = "acquire with fills in flight";
    line_hold[a>>7] = 100;
    load(1, a);
    wait_cycles(20);
    for (int b = 0; b < 64; b++) ext_write(a + b, 8'h80 + 8'(b));
    fence(0, `THB_SCOPE_AGENT, `THB_SEM_ACQ);
    load(0, a);
    load(0, a + 64);
    drain(test_case);
    line_hold.delete(a >> 7);
    wait_cycles(150);
    load(2, a);
    load(0, a);
    load(0, a + 64);
    drain(test_case);

    test_case = "two acquires back to back";
    a = line_addr(14, 44);
    line_hold[a>>7] = 150;
    load(1, a);
    wait_cycles(20);
    for (int b = 0; b < 64; b++) ext_write(a + b, 8'h90 + 8'(b));
    fence(0, `THB_SCOPE_AGENT, `THB_SEM_ACQ);
    fence(0, `THB_SCOPE_AGENT, `THB_SEM_ACQ);
    load(0, a);
    fence(2, `THB_SCOPE_SYSTEM, `THB_SEM_ACQ_REL);
    drain(test_case);
    line_hold.delete(a >> 7);
    wait_cycles(200);
    load(0, a);
    load(2, a + 64);
    drain(test_case);
  endtask

  // The held read is performed before the acquire, so its data is stale
  task automatic case_old_generation_install();
    longint a = line_addr(31, 61);
    test_case = "l1_old_generation_install: fill from before an acquire installs nothing";
    line_hold[a>>7] = 120;
    load(1, a);
    wait_cycles(30);
    for (int b = 0; b < 64; b++) ext_write(a + b, 8'hC0 + 8'(b));
    fence(0, `THB_SCOPE_AGENT, `THB_SEM_ACQ);
    drain(test_case);
    line_hold.delete(a >> 7);
    wait_cycles(20);
    if (find_way(a) >= 0) fail("fill requested before an acquire left its line in the L1");

    load(0, a);
    load(2, a + 64);
    drain(test_case);
  endtask

  task automatic case_release_atomic();
    test_case = "scope_release_atomic: release drains atomics and loads";
    pick_xf(15, 16);
    line_hold[X_LINE>>7] = -1;
    atomic(0, X_LINE, `THB_AMO_SWAP, 64'h1);
    load(2, X_LINE + 64);
    store(0, F_LINE, 64'h1, `THB_SEM_REL);
    wait_cycles(150);
    if (performed(F_LINE)) fail("store-release sent before the atomic was answered");
    line_hold.delete(X_LINE >> 7);
    drain(test_case);
    if (!(perform_seq[X_LINE>>7] < perform_seq[F_LINE>>7]))
      fail("release store overtook the atomic");
    atomic(1, X_LINE + 4, `THB_AMO_ADD, 64'h1, `THB_SEM_ACQ_REL);
    fence(1, `THB_SCOPE_SYSTEM, `THB_SEM_REL);
    drain(test_case);
  endtask

  task automatic case_release_other_wave();
    test_case = "scope_release_other_wave: release sends entries of other wavefronts";
    cfg_wcb_idle = 16'hffff;
    pick_xf(17, 18);
    store(0, X_LINE, 64'hff);
    fence(0, `THB_SCOPE_WG, `THB_SEM_REL);
    drain(test_case);
    fence(1, `THB_SCOPE_WG, `THB_SEM_ACQ);
    store(1, F_LINE, 64'hff, `THB_SEM_REL);
    drain(test_case);
    if (!performed(X_LINE)) fail("release did not send the other wavefront's entry");
    if (!(perform_seq[X_LINE>>7] < perform_seq[F_LINE>>7]))
      fail("release store overtook the other entry");
    cfg_wcb_idle = 16'd64;
  endtask

  task automatic case_acquire_flip_order();
    test_case = "scope_acquire_flip_order: system acquire then stale line";
    pick_xf(19, 20);
    load(0, X_LINE, `THB_SCOPE_AGENT, `THB_SEM_NONE, `THB_MTYPE_SYSTEM);
    drain(test_case);
    for (int b = 0; b < 64; b++) ext_write(X_LINE + b, 8'hA0);
    for (int b = 0; b < 64; b++) ext_write(F_LINE + b, 8'hA1);
    load(0, F_LINE, `THB_SCOPE_SYSTEM, `THB_SEM_NONE, `THB_MTYPE_SYSTEM);
    fence(0, `THB_SCOPE_SYSTEM, `THB_SEM_ACQ);
    load(1, X_LINE, `THB_SCOPE_AGENT, `THB_SEM_NONE, `THB_MTYPE_SYSTEM);
    load(0, X_LINE, `THB_SCOPE_AGENT, `THB_SEM_NONE, `THB_MTYPE_SYSTEM);
    drain(test_case);
    load(0, F_LINE, `THB_SCOPE_AGENT, `THB_SEM_ACQ, `THB_MTYPE_SYSTEM);
    load(0, X_LINE, `THB_SCOPE_AGENT, `THB_SEM_NONE, `THB_MTYPE_SYSTEM);
    drain(test_case);
  endtask

  task automatic case_old_generation_fill();
    test_case = "scope_old_generation_fill: old-generation fill never installs";
    pick_xf(21, 22);
    line_hold[X_LINE>>7] = 150;
    load(1, X_LINE, `THB_SCOPE_AGENT, `THB_SEM_NONE, `THB_MTYPE_SYSTEM);
    wait_cycles(20);
    for (int b = 0; b < 64; b++) ext_write(X_LINE + b, 8'hB0);
    for (int b = 0; b < 64; b++) ext_write(F_LINE + b, 8'hB1);
    fence(0, `THB_SCOPE_SYSTEM, `THB_SEM_ACQ);
    load(2, F_LINE, `THB_SCOPE_SYSTEM, `THB_SEM_NONE, `THB_MTYPE_SYSTEM);
    fence(2, `THB_SCOPE_SYSTEM, `THB_SEM_ACQ);
    load(2, X_LINE, `THB_SCOPE_AGENT, `THB_SEM_NONE, `THB_MTYPE_SYSTEM);
    drain(test_case);
    line_hold.delete(X_LINE >> 7);
    wait_cycles(200);
    load(3, X_LINE, `THB_SCOPE_AGENT, `THB_SEM_NONE, `THB_MTYPE_SYSTEM);
    load(2, X_LINE, `THB_SCOPE_AGENT, `THB_SEM_NONE, `THB_MTYPE_SYSTEM);
    load(0, X_LINE, `THB_SCOPE_AGENT, `THB_SEM_NONE, `THB_MTYPE_SYSTEM);
    drain(test_case);
  endtask

  // ---------------------------------------------------------------------------
  // Transit RAM errors
  // ---------------------------------------------------------------------------

  `define L1T_UNIT dut
  `include "thb_l1_transit_backdoor.svh"
  `undef L1T_UNIT

  localparam int WAVE_DATA = 2;
  localparam int TRANSIT_LIMIT = 2000;

  function automatic int find_mshr(longint addr);
    for (int m = 0; m < 64; m++)
      if (dut.u_mshr.valid_reg[m] && dut.u_mshr.line_reg[m] == 33'(addr >> 7)) return m;
    return -1;
  endfunction

  function automatic int find_wcb(longint addr);
    for (int i = 0; i < 16; i++)
      if (dut.u_back.u_wcb.valid_reg[i] && dut.u_back.u_wcb.line_reg[i] == 33'(addr >> 7)) return i;
    return -1;
  endfunction

  // Exactly one record since the log was cleared, with the source, severity,
  // RAM identifier and address that the interface datasheet gives
  task automatic check_transit(int source, bit uncorrected, int ram, longint addr);
    logic [`THB_EVT_W-1:0] e;
    if (event_log.size() != 1) begin
      fail($sformatf("%0d records, expected one", event_log.size()));
      return;
    end
    e = event_log[0];
    if (e[`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB] != 4'(source))
      fail($sformatf("record source %0d, expected %0d", e[`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB], source));
    if (e[`THB_EVT_SEV] != uncorrected) fail("wrong record severity");
    if (e[`THB_EVT_SYN_MSB:`THB_EVT_SYN_LSB] != 8'(ram))
      fail($sformatf("record RAM %0h, expected %0h", e[`THB_EVT_SYN_MSB:`THB_EVT_SYN_LSB], ram));
    if (e[`THB_EVT_ADDR_MSB:`THB_EVT_ADDR_LSB] != 40'(addr))
      fail($sformatf("record address %h, expected %h", e[`THB_EVT_ADDR_MSB:`THB_EVT_ADDR_LSB], addr));
  endtask

  // Three loads of one line held at the L2 model, merged into one MSHR
  task automatic hold_three_loads(longint a, output int m);
    longint start = cycle;
    line_hold[a>>7] = -1;
    load(0, a);
    load(1, a + 64);
    load(2, a);
    m = -1;
    while (m < 0 || dut.u_mshr.count_reg[m] != 3) begin
      @(negedge clk);
      m = find_mshr(a);
      if (cycle - start > TRANSIT_LIMIT) fail("three loads did not merge into one MSHR");
    end
  endtask

  task automatic case_mshr_transit();
    longint a = line_addr(24, 70);
    longint b = line_addr(26, 70);
    longint start;
    longint err_before;
    int m;

    // Tag bit of the second merged request
    test_case = "MSHR merged request single-bit error";
    hold_three_loads(a, m);
    event_log.delete();
    mshr_slot_flip(1, m, 4);
    line_hold.delete(a >> 7);
    drain(test_case);
    wait_cycles(5);
    check_transit(`THB_EVT_TRANSIT, 0, `THB_TRAM_L1_MSHR, {a[39:7], 7'd0});

    // Tag and wavefront bits of the second request: the other two loads and
    // every later request complete with an error, and only the lost load
    // stays open
    test_case = "MSHR merged request double-bit error, fatal";
    a = line_addr(25, 70);
    hold_three_loads(a, m);
    event_log.delete();
    err_before = err_responses;
    mshr_slot_flip(1, m, 3, 12);
    err_all = 1;
    line_hold.delete(a >> 7);
    start = cycle;
    while (outstanding.size() != 1) begin
      @(posedge clk);
      if (cycle - start > DRAIN_LIMIT) fail("loads beside the lost one did not complete");
    end
    foreach (outstanding[t])
      if (outstanding[t].r.wave != 1) fail("the open load is not the one whose entry was lost");
    wait_cycles(5);
    check_transit(`THB_EVT_FATAL, 1, `THB_TRAM_L1_MSHR, {a[39:7], 7'd0});
    if (!err_required) fail("no fatal record seen");

    // Answers leave in merge order, so the first load may complete cleanly
    // before the lost entry is reached, and the third completes with an error
    if (err_responses < err_before + 1)
      fail("load merged after the lost entry completed without an error");
    err_before = err_responses;

    // A hit, a miss and a release of the lost load's wavefront
    load(3, a);
    load(4, b);
    fence(1, `THB_SCOPE_AGENT, `THB_SEM_REL);
    start = cycle;
    while (outstanding.size() != 1 || wave_q[1].size() != 0 || wave_q[3].size() != 0 ||
           wave_q[4].size() != 0 || s_core_valid) begin
      @(posedge clk);
      if (cycle - start > DRAIN_LIMIT) fail("requests after the fatal error did not complete");
    end
    if (err_responses != err_before + 3)
      fail($sformatf("%0d error responses, expected three", err_responses - err_before));
    do_reset();
    err_all = 0;
    err_required = 0;
    wait_init();
  endtask

  task automatic case_wcb_transit();
    longint a = line_addr(27, 70);
    longint poisoned_before;
    int i;

    // Written granule, found when the entry is sent
    test_case = "WCB data single-bit error on the send";
    cfg_wcb_idle = 16'hffff;
    store(0, a, 64'h0000_0000_ffff_ffff);
    drain(test_case);
    wait_cycles(5);
    i = find_wcb(a);
    if (i < 0) fail("store not held in the WCB");
    event_log.delete();
    poisoned_before = poisoned_beats;
    wcb_data_flip(2 * i, transit_bit(1, 17));
    fence(0, `THB_SCOPE_AGENT, `THB_SEM_REL);
    drain(test_case);
    wait_cycles(5);
    check_transit(`THB_EVT_TRANSIT, 0, `THB_TRAM_L1_WCB_DATA, {a[39:7], 7'd0});
    if (poisoned_beats != poisoned_before) fail("corrected beat sent with poison");
    load(1, a);
    drain(test_case);

    // Found by the merge of a later store, which writes the row back
    // corrected, so the send finds nothing more
    test_case = "WCB data single-bit error on a merge";
    a = line_addr(28, 70);
    store(0, a, 64'h0000_0000_0000_00ff);
    drain(test_case);
    wait_cycles(5);
    i = find_wcb(a);
    if (i < 0) fail("store not held in the WCB");
    event_log.delete();
    wcb_data_flip(2 * i, transit_bit(0, 3));
    store(1, a, 64'h0000_0000_0000_ff00);
    drain(test_case);
    wait_cycles(5);
    fence(0, `THB_SCOPE_AGENT, `THB_SEM_REL);
    fence(1, `THB_SCOPE_AGENT, `THB_SEM_REL);
    drain(test_case);
    wait_cycles(5);
    check_transit(`THB_EVT_TRANSIT, 0, `THB_TRAM_L1_WCB_DATA, {a[39:7], 7'd0});
    load(2, a);
    drain(test_case);

    // Two bits of granule 2: its eight bytes reach the L2 poisoned, the
    // other granules clean
    test_case = "WCB data double-bit error";
    a = line_addr(29, 70);
    store(0, a, '1);
    drain(test_case);
    wait_cycles(5);
    i = find_wcb(a);
    if (i < 0) fail("store not held in the WCB");
    event_log.delete();
    poisoned_before = poisoned_beats;
    wcb_data_flip(2 * i, transit_bit(2, 5), transit_bit(2, 30));
    fence(0, `THB_SCOPE_AGENT, `THB_SEM_REL);
    drain(test_case);
    wait_cycles(5);
    check_transit(`THB_EVT_TRANSIT, 1, `THB_TRAM_L1_WCB_DATA, {a[39:7], 7'd0});
    if (poisoned_beats != poisoned_before + 1) fail("write beat not poisoned");
    for (int b = 0; b < 64; b++) begin
      if (poisoned_addr.exists(a + b) != (b / 8 == 2))
        fail($sformatf("byte %0d poisoned %0d at the L2", b, poisoned_addr.exists(a + b)));
    end
    cfg_wcb_idle = 16'd64;
  endtask

  // A data bit of chunk 1 flipped while the buffer waits for its answers:
  // both loads answered with an error, one record, and a later load of the
  // chunk reads the L2 again with the right data
  task automatic case_fill_transit();
    longint a = line_addr(27, 72);
    longint start;
    longint err_before;
    int reads_before;
    int m;
    int b;

    test_case = "fill buffer parity error";
    line_hold[a>>7] = -1;
    load(0, a + 64);
    load(1, a + 64);
    start = cycle;
    m = -1;
    while (m < 0 || dut.u_mshr.count_reg[m] != 2) begin
      @(negedge clk);
      m = find_mshr(a);
      if (cycle - start > TRANSIT_LIMIT) fail("two loads did not merge into one MSHR");
    end
    rsp_hold = 1;
    line_hold.delete(a >> 7);
    b = -1;
    while (b < 0) begin
      @(negedge clk);
      for (int k = 0; k < 2; k++)
        if (dut.u_mshr.buf_state_reg[k] == 2 && dut.u_mshr.buf_mshr_reg[k] == 6'(m)) b = k;
      if (cycle - start > TRANSIT_LIMIT) fail("fill buffer did not fill");
    end
    event_log.delete();
    err_before = err_responses;
    err_all = 1;
    fill_buffer_flip(b, 512 + 77);
    rsp_hold = 0;
    drain(test_case);
    wait_cycles(5);
    err_all = 0;
    check_transit(`THB_EVT_TRANSIT, 1, `THB_TRAM_L1_FILL, {a[39:7], 7'd0});
    if (err_responses != err_before + 2)
      fail($sformatf("%0d error responses, expected two", err_responses - err_before));

    // Either the line was not installed, or it was installed with the
    // buffer's parity and the array finds the error: one read either way
    $display("fill buffer parity error: line %s installed", find_way(a) >= 0 ? "was" : "was not");
    event_log.delete();
    reads_before = reads_of(a >> 7);
    load(2, a + 64);
    drain(test_case);
    wait_cycles(5);
    if (reads_of(a >> 7) != reads_before + 1) fail("chunk with the flipped bit was not read again");
    foreach (event_log[k])
      if (event_log[k][`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB] != `THB_EVT_L1_DATA)
        fail("record other than a data parity record on the reread");
  endtask

  // Flips the parked acquire data of a wavefront after it is written and
  // before its response reads it
  task automatic flip_parked_acquire(int wave, int first, int second);
    longint start = cycle;
    while (dut.u_back.u_scope.state_reg[wave] != WAVE_DATA) begin
      @(negedge clk);
      if (cycle - start > TRANSIT_LIMIT) fail("load-acquire did not wait for its data");
    end
    while (dut.u_back.u_scope.state_reg[wave] == WAVE_DATA) begin
      @(negedge clk);
      if (cycle - start > TRANSIT_LIMIT) fail("load-acquire data did not arrive");
    end
    if (dut.u_back.u_scope.rsp_busy_reg) fail("acquire data read before the flip");
    scope_acq_flip(wave, first, second);
  endtask

  task automatic case_scope_transit();
    longint a = line_addr(30, 71);
    longint err_before;

    test_case = "scope acquire RAM single-bit error";
    event_log.delete();
    load(3, a, `THB_SCOPE_SYSTEM, `THB_SEM_ACQ);
    flip_parked_acquire(3, transit_bit(5, 9), -1);
    drain(test_case);
    wait_cycles(5);
    check_transit(`THB_EVT_TRANSIT, 0, `THB_TRAM_SCOPE, 3);

    test_case = "scope acquire RAM double-bit error";
    a = line_addr(31, 71);
    event_log.delete();
    err_before = err_responses;
    err_ok_wave = 5;
    load(5, a, `THB_SCOPE_SYSTEM, `THB_SEM_ACQ);
    flip_parked_acquire(5, transit_bit(6, 1), transit_bit(6, 60));
    drain(test_case);
    wait_cycles(5);
    err_ok_wave = -1;
    check_transit(`THB_EVT_TRANSIT, 1, `THB_TRAM_SCOPE, 5);
    if (err_responses != err_before + 1) fail("load-acquire with lost data answered without error");
  endtask

  // ---------------------------------------------------------------------------
  // Single-bit flips in the transit RAMs during random traffic
  // ---------------------------------------------------------------------------

  // A flip lands in a word that holds live data: a written granule of a WCB
  // entry, a used slot of a live MSHR, or parked acquire data not yet read.
  // A flip that the design overwrites before reading it leaves no record, so
  // the run checks that every record is corrected, that there are no more
  // records than flips, and that no response and no L2 byte differs from the
  // model.
  // A word is not flipped again within REFLIP_CYCLES, so two flips never
  // meet in one live word and make a double-bit error.
  localparam longint REFLIP_CYCLES = 3000;

  bit inject_on = 0;
  int injected[3];
  longint transit_before;
  longint flipped_at[int];

  function automatic bit may_flip(int key);
    if (flipped_at.exists(key) && cycle - flipped_at[key] < REFLIP_CYCLES) return 0;
    flipped_at[key] = cycle;
    return 1;
  endfunction

  function automatic bit inject_wcb();
    int i = $urandom % 16;
    int start = $urandom % 16;
    logic [127:0] mask;
    if (!dut.u_back.u_wcb.valid_reg[i]) return 0;
    mask = dut.u_back.u_wcb.byte_mask_reg[i];
    for (int k = 0; k < 16; k++) begin
      automatic int g = (k + start) % 16;
      if (mask[8*g+:8] != 0) begin
        if (!may_flip(16 * i + g)) return 0;
        wcb_data_flip(2 * i + g / 8, transit_bit(g % 8, $urandom % 73));
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit inject_mshr();
    int m = $urandom % 64;
    int n;
    int slot;
    if (!dut.u_mshr.valid_reg[m]) return 0;
    n = dut.u_mshr.count_reg[m];
    if (n == 0) return 0;
    slot = $urandom % n;
    if (!may_flip(1000 + 8 * m + slot)) return 0;
    mshr_slot_flip(slot, m, $urandom % 24);
    return 1;
  endfunction

  function automatic bit inject_scope();
    for (int w = 0; w < WAVES; w++) begin
      automatic int st = dut.u_back.u_scope.state_reg[w];
      if (st > WAVE_DATA && dut.u_back.u_scope.has_data_reg[w] &&
          !(dut.u_back.u_scope.rsp_busy_reg && dut.u_back.u_scope.rsp_wave_reg == 6'(w))) begin
        automatic int g = $urandom % 8;
        if (!may_flip(2000 + 8 * w + g)) continue;
        scope_acq_flip(w, transit_bit(g, $urandom % 73));
        return 1;
      end
    end
    return 0;
  endfunction

  task automatic transit_injector();
    while (inject_on) begin
      @(negedge clk);
      if (inject_on && $urandom % 20 == 0) begin
        automatic int kind = $urandom % 3;
        automatic bit done = (kind == 0) ? inject_wcb() : (kind == 1) ? inject_mshr() :
            inject_scope();
        if (done) injected[kind]++;
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && m_evt_valid && inject_on &&
        (m_evt_data[`THB_EVT_SEV] != `THB_EVT_SEV_CORRECTED ||
         m_evt_data[`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB] == `THB_EVT_FATAL))
      fail("uncorrected record from a single-bit flip");
  end

  task automatic case_random_transit(int count);
    longint records;
    test_case = "random traffic with single-bit transit RAM flips";
    injected = '{0, 0, 0};
    flipped_at.delete();
    transit_before = events_transit;
    inject_on = 1;
    fork
      transit_injector();
    join_none
    max_delay = 20;
    case_random(count, 1, 0);
    max_delay = 8;
    inject_on = 0;
    wait_cycles(20);
    records = events_transit - transit_before;
    $display("transit flips: WCB %0d, MSHR %0d, scope %0d; corrected records %0d", injected[0],
             injected[1], injected[2], records);
    if (injected[0] == 0 || injected[1] == 0) fail("no flip injected into the WCB or the MSHRs");
    if (records == 0) fail("no flip was found");
    if (records > injected[0] + injected[1] + injected[2]) fail("more records than flips");
  endtask

  // Random traffic over a small pool of lines, with back-end traffic beside it
  task automatic case_random(int count, bit with_zb, bit stop_midway);
    longint pool[16];
    bit [1:0] pool_mtype[16];
    int issued = 0;
    for (int i = 0; i < 16; i++) begin
      pool[i] = line_addr(i % 6 + 23, 50 + i / 6 + i % 3);
      pool_mtype[i] = (i == 13) ? `THB_MTYPE_UNCACHED : (i >= 10) ? `THB_MTYPE_SYSTEM : `THB_MTYPE_AGENT;
    end
    rsp_throttle = 1;
    while (issued < count) begin
      int w = $urandom % 8;
      if (wave_q[w].size() < 3) begin
        int i = $urandom % 16;
        longint a = pool[i] + ($urandom % 2) * 64;
        bit [1:0] mt = pool_mtype[i];
        bit [1:0] sc = ($urandom % 4 == 0) ? `THB_SCOPE_SYSTEM : ($urandom % 3 == 0) ? `THB_SCOPE_WG :
            `THB_SCOPE_AGENT;
        int r = $urandom % 100;
        bit [63:0] m = {$urandom, $urandom};
        if (r < 42) load(w, a, sc, ($urandom % 8 == 0) ? `THB_SEM_ACQ : `THB_SEM_NONE, mt);
        else if (r < 72) store(w, a, m, `THB_SEM_NONE, sc, mt);
        else if (r < 77) store(w, a, m, `THB_SEM_REL, sc, mt);
        else if (r < 85)
          atomic(w, {a[39:6], 6'd0} + 8 * ($urandom % 8), 4'($urandom % 10), {$urandom, $urandom},
                 2'($urandom % 4), sc, mt, 1'($urandom % 2));
        else if (r < 92) fence(w, sc, 2'($urandom % 4));
        else begin
          int b = $urandom % 64;
          ext_write(a + b, 8'h80 + 8'($urandom % 120));
        end
        issued++;
      end
      if (with_zb && zb_q.size() < 2 && $urandom % 4 == 0) begin
        bit [1:0] sz = 2'($urandom % 4);
        longint za = 64'h40_0000 + (($urandom % 64) << 8);
        if (sz == `THB_SIZE_32) za += 32 * ($urandom % 8);
        if (sz == `THB_SIZE_64) za += 64 * ($urandom % 4);
        if (sz == `THB_SIZE_128) za += 128 * ($urandom % 2);
        zb_issue(1'($urandom % 2), sz, za);
      end
      if ($urandom % 200 == 0) cfg_wcb_idle = 16'($urandom % 40);
      @(posedge clk);
      if (stop_midway && issued > count / 2) return;
    end
    drain(test_case);
    rsp_throttle = 0;
  endtask

  task automatic case_reset();
    test_case = "reset in mid-traffic";
    fork
      case_random(400, 1, 1);
    join
    do_reset();
    test_case = "access in the first cycle after reset";
    load(0, line_addr(1, 1));
    store(1, line_addr(2, 2), 64'hff);
    begin
      longint start = cycle;
      while (!init_done) @(posedge clk);
      wait_cycles(2);
      if (outstanding.size() == 0) fail("request not accepted in the first cycle after init_done");
      if (cycle - start > 1024) fail("init_done late");
    end
    drain(test_case);
    test_case = "random traffic after reset";
    case_random(300, 1, 0);
  endtask

  // The barrier acknowledgement of one slice carries the error bit. Each
  // system release of the wavefront completes with an error, a store-release
  // or atomic with release is not performed, and an agent release, of the
  // wavefront or of another in the same batch, completes without one.
  function automatic int writes_of(longint line);
    return line_writes.exists(line >> 7) ? line_writes[line>>7] : 0;
  endfunction

  task automatic case_barrier_error();
    int           lines_before;
    byte unsigned word_before  [16];
    test_case = "scope_barrier_error: barrier acknowledged with an error";
    pick_xf(23, 24);
    store(3, X_LINE, 64'hffff_ffff);
    drain(test_case);
    bar_err_slices = 4'b0100;
    rel_fail_wave = 3;
    rel_fail_responses = 0;
    for (int b = 0; b < 16; b++) word_before[b] = mem_read(X_LINE + 32 + longint'(b));
    lines_before = writes_of(F_LINE);

    store(3, X_LINE, 64'hff00);
    fence(3, `THB_SCOPE_SYSTEM, `THB_SEM_REL);
    fence(4, `THB_SCOPE_AGENT, `THB_SEM_REL);
    drain(test_case);
    store(3, F_LINE, 64'hff, `THB_SEM_REL, `THB_SCOPE_SYSTEM);
    drain(test_case);
    atomic(3, X_LINE + 32, `THB_AMO_ADD, 64'h1, `THB_SEM_REL, `THB_SCOPE_SYSTEM);
    drain(test_case);
    atomic(3, X_LINE + 40, `THB_AMO_SWAP, 64'h5, `THB_SEM_ACQ_REL, `THB_SCOPE_SYSTEM,
           `THB_MTYPE_SYSTEM);
    drain(test_case);
    fence(3, `THB_SCOPE_SYSTEM, `THB_SEM_ACQ_REL);
    fence(3, `THB_SCOPE_AGENT, `THB_SEM_REL);
    store(3, F_LINE + 64, 64'hff, `THB_SEM_REL, `THB_SCOPE_AGENT);
    drain(test_case);
    $display("system releases failed after a barrier error: %0d of 5", rel_fail_responses);
    if (rel_fail_responses != 5)
      fail($sformatf("%0d system releases failed, 5 expected", rel_fail_responses));
    if (writes_of(F_LINE) != lines_before + 1)
      fail("store-release after a barrier error was performed");
    for (int b = 0; b < 16; b++) begin
      if (mem_read(X_LINE + 32 + longint'(b)) != word_before[b])
        fail($sformatf("atomic with release after a barrier error changed byte %0d", b));
    end

    // The next barrier without the error bit
    bar_err_slices = '0;
    rel_fail_wave = -1;
    store(3, F_LINE, 64'hff, `THB_SEM_REL, `THB_SCOPE_SYSTEM);
    atomic(3, X_LINE + 32, `THB_AMO_ADD, 64'h1, `THB_SEM_REL, `THB_SCOPE_SYSTEM);
    fence(3, `THB_SCOPE_SYSTEM, `THB_SEM_ACQ_REL);
    drain(test_case);
    if (writes_of(F_LINE) != lines_before + 2)
      fail("store-release after the barrier error was cleared was not performed");
  endtask

  task automatic run_cases();
    case_latency();
    case_merge();
    case_mshr_full();
    case_wcb_merge();
    case_wcb_full();
    case_wcb_send();
    case_wcb_idle_hold();
    case_same_line();
    case_store_atomic();
    case_mtype_wcb_agent_second();
    case_mtype_wcb_agent_first();
    case_mtype_wcb_system_release();
    case_mtype_mshr(0);
    case_mtype_mshr(1);
    case_parity();
    case_fence_parity();
    case_acquire_fills();
    case_old_generation_install();
    case_release_atomic();
    case_release_other_wave();
    case_acquire_flip_order();
    case_old_generation_fill();
    case_wcb_transit();
    case_fill_transit();
    case_scope_transit();
    case_mshr_transit();
    test_case = "random traffic with back-end traffic";
    max_delay = 20;
    case_random(3000, 1, 0);
    max_delay = 8;
    case_random_transit(1500);
    case_reset();
    case_barrier_error();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) void'($value$plusargs("verilator+seed+%d", seed));
    void'($urandom(seed));
    cfg_wcb_idle = 16'd64;
    rst_n = 0;
    wait_cycles(4);
    @(negedge clk);
    rst_n = 1;
    wait_init();
    run_cases();
    $display("L1 hit latency: %0d cycles (limit %0d)", hit_latency, HIT_LIMIT);
    $display("responses %0d, back-end transfers %0d, parity events %0d (tag %0d, data %0d)",
             responses, zb_done, events_tag + events_data, events_tag, events_data);
    $display("transit RAM records %0d, fatal records %0d, error responses %0d, poisoned write beats %0d",
             events_transit, events_fatal, err_responses, poisoned_beats);
    $display(
        "MSHRs in use at most %0d of 64, merged requests at most %0d of 8, WCB entries at most %0d of 16",
        max_mshrs, max_merged, max_wcb);
    $display("replays %0d, generation flips %0d, release batches %0d", replays, flips, releases);
    $display("WCB merge reads %0d, of which bypassed %0d", merge_reads, merge_bypasses);
    if (merge_bypasses == 0) fail("no WCB merge took the bypass");
    if (max_mshrs != 64 || max_merged != 8 || max_wcb != 16)
      fail("a resource limit was not reached");
    $display("TEST PASSED");
    $finish;
  end

endmodule
