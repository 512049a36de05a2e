// =============================================================================
// tb_l2_maint.sv
// Unit test for the slice maintenance engine
// =============================================================================

`include "thb_defs.vh"

module tb_l2_maint;

  localparam int SLICE = 2;
  localparam int SETS = `THB_L2_SETS;
  localparam int WAYS = `THB_L2_WAYS;
  localparam int TE_W = `THB_TE_W;
  localparam int WBB = `THB_L2_WBB_ENTRIES;
  localparam int SURF_W = `THB_SURF_W;
  localparam int PIPE_LATENCY = 4;
  localparam int COMMANDS = 36;
  localparam longint WATCHDOG_CYCLES = 3_000_000;
  localparam longint COMMAND_LIMIT = 200_000;

  // Address window of the populated lines: 4 MB
  localparam int WINDOW_HI = 8;

  localparam logic [1:0] KIND_PROBE = 2'd0;
  localparam logic [1:0] KIND_LINE = 2'd1;
  localparam logic [1:0] KIND_BLOCK = 2'd2;
  localparam logic [1:0] STATUS_DONE = 2'd0;
  localparam logic [1:0] STATUS_SKIP = 2'd1;
  localparam logic [1:0] STATUS_BUSY = 2'd2;

  localparam logic [3:0] CODE_RAW = `THB_ZCODE_RAW;
  localparam logic [3:0] CODE_CLEAR = `THB_ZCODE_CLEAR;

  // ===========================================================================
  // Clock, reset, watchdog and the design
  // ===========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  int     errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  logic                 s_maint_valid;
  logic                 s_maint_ready;
  logic [          2:0] s_maint_op;
  logic [         39:0] s_maint_start;
  logic [         39:0] s_maint_end;
  logic [          3:0] s_maint_surface;
  logic                 m_maint_done;
  logic                 m_maint_err;
  logic [          3:0] m_surf_index;
  logic [   SURF_W-1:0] s_surf_entry;
  logic                 m_walk_valid;
  logic                 m_walk_ready;
  logic [          1:0] m_walk_kind;
  logic [          8:0] m_walk_set;
  logic [          3:0] m_walk_way;
  logic [         21:0] m_walk_tag;
  logic [          2:0] m_walk_action;
  logic [         39:0] m_walk_addr;
  logic                 s_walk_rsp_valid;
  logic [          1:0] s_walk_rsp_kind;
  logic [          8:0] s_walk_rsp_set;
  logic [         39:0] s_walk_rsp_addr;
  logic [          1:0] s_walk_rsp_status;
  logic [WAYS*TE_W-1:0] s_walk_rsp_entries;
  logic                 s_walk_rsp_write;
  logic [          6:0] s_walk_rsp_wbb;
  logic                 s_wdone_valid;
  logic [          6:0] s_wdone_id;
  logic                 s_wdone_err;
  logic                 m_hold_valid;
  logic [          3:0] m_hold_surface;
  logic                 s_surface_idle;
  logic                 m_hold_all;
  logic                 s_park_idle;
  logic                 m_meta_valid;
  logic                 m_meta_ready;
  logic [          1:0] m_meta_op;
  logic                 s_meta_done;
  logic                 s_meta_err;
  logic                 m_code_valid;
  logic                 m_code_ready;
  logic [          1:0] m_code_op;
  logic [         39:0] m_code_addr;
  logic                 busy;

  thb_l2_maint #(
      .SLICE_ID(SLICE)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_maint_valid     (s_maint_valid),
      .s_maint_ready     (s_maint_ready),
      .s_maint_op        (s_maint_op),
      .s_maint_start     (s_maint_start),
      .s_maint_end       (s_maint_end),
      .s_maint_surface   (s_maint_surface),
      .m_maint_done      (m_maint_done),
      .m_maint_err       (m_maint_err),
      .m_surf_index      (m_surf_index),
      .s_surf_entry      (s_surf_entry),
      .m_walk_valid      (m_walk_valid),
      .m_walk_ready      (m_walk_ready),
      .m_walk_kind       (m_walk_kind),
      .m_walk_set        (m_walk_set),
      .m_walk_way        (m_walk_way),
      .m_walk_tag        (m_walk_tag),
      .m_walk_action     (m_walk_action),
      .m_walk_addr       (m_walk_addr),
      .s_walk_rsp_valid  (s_walk_rsp_valid),
      .s_walk_rsp_kind   (s_walk_rsp_kind),
      .s_walk_rsp_set    (s_walk_rsp_set),
      .s_walk_rsp_addr   (s_walk_rsp_addr),
      .s_walk_rsp_status (s_walk_rsp_status),
      .s_walk_rsp_entries(s_walk_rsp_entries),
      .s_walk_rsp_write  (s_walk_rsp_write),
      .s_walk_rsp_wbb    (s_walk_rsp_wbb),
      .s_wdone_valid     (s_wdone_valid),
      .s_wdone_id        (s_wdone_id),
      .s_wdone_err       (s_wdone_err),
      .s_evict_idle      (1'b1),
      .s_evict_err       (1'b0),
      .m_hold_valid      (m_hold_valid),
      .m_hold_surface    (m_hold_surface),
      .m_hold_all        (m_hold_all),
      .s_park_idle       (s_park_idle),
      .s_surface_idle    (s_surface_idle),
      .m_meta_valid      (m_meta_valid),
      .m_meta_ready      (m_meta_ready),
      .m_meta_op         (m_meta_op),
      .s_meta_done       (s_meta_done),
      .s_meta_err        (s_meta_err),
      .m_code_valid      (m_code_valid),
      .m_code_ready      (m_code_ready),
      .m_code_op         (m_code_op),
      .m_code_addr       (m_code_addr),
      .busy              (busy)
  );

  task automatic fail(string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // ===========================================================================
  // Reference address rules
  // ===========================================================================

  function automatic logic [1:0] slice_of(logic [39:0] addr);
    logic [1:0] s;
    s = addr[9:8];
    for (int bit_index = 10; bit_index < 40; bit_index += 2) s ^= addr[bit_index+:2];
    return s;
  endfunction

  // Full address of a tag entry: the slice bits are the ones that hash to SLICE
  function automatic logic [39:0] addr_of(logic [21:0] tag, logic [8:0] set);
    logic [39:0] a;
    a = {tag[21:1], set, 2'b00, tag[0], 7'b0};
    a[9:8] = slice_of(a) ^ 2'(SLICE);
    return a;
  endfunction

  function automatic logic [21:0] tag_of(logic [39:0] a);
    return {a[39:19], a[7]};
  endfunction

  // ===========================================================================
  // Cache model
  // ===========================================================================

  logic   [      21:0] c_tag      [SETS]          [WAYS];
  bit                  c_valid    [SETS]          [WAYS];
  bit                  c_dirty    [SETS]          [WAYS];
  bit                  c_managed  [SETS]          [WAYS];
  bit                  c_pending  [SETS]          [WAYS];
  longint              c_resolve  [SETS]          [WAYS];
  bit                  c_raw_mark [SETS]          [WAYS];
  bit                  c_store_raw[SETS]          [WAYS];

  // Codes in memory, per block address, default RAW
  logic   [       3:0] code_of    [logic  [39:0]];

  // Surface table of the slice
  logic   [SURF_W-1:0] surf_table [  16];

  function automatic bit present(int s, int w);
    return c_valid[s][w] || c_pending[s][w];
  endfunction

  function automatic logic [TE_W-1:0] entry_of(int s, int w);
    logic [TE_W-1:0] e;
    e = '0;
    e[`THB_TE_TAG_MSB:`THB_TE_TAG_LSB] = c_tag[s][w];
    if (c_valid[s][w]) e[`THB_TE_VALID_MSB:`THB_TE_VALID_LSB] = 4'hF;
    if (c_dirty[s][w]) e[`THB_TE_DIRTY_MSB:`THB_TE_DIRTY_LSB] = 4'hF;
    e[`THB_TE_MANAGED] = c_managed[s][w];
    e[`THB_TE_PENDING] = c_pending[s][w];
    return e;
  endfunction

  function automatic logic [39:0] surf_base(int n);
    return {surf_table[n][`THB_SURF_BASE_MSB:`THB_SURF_BASE_LSB], 16'h0};
  endfunction

  function automatic longint surf_blocks(int n);
    return longint'(surf_table[n][`THB_SURF_PITCH_MSB:`THB_SURF_PITCH_LSB]) *
        longint'(surf_table[n][`THB_SURF_HEIGHT_MSB:`THB_SURF_HEIGHT_LSB]);
  endfunction

  function automatic bit in_surface(int n, logic [39:0] a);
    return (a >= surf_base(n)) && (longint'(a) < longint'(surf_base(n)) + surf_blocks(n) * 256);
  endfunction

  // Surface of an address, -1 when unmanaged
  function automatic int surface_of(logic [39:0] a);
    for (int n = 0; n < 16; n++) if (surf_table[n][`THB_SURF_ENABLE] && in_surface(n, a)) return n;
    return -1;
  endfunction

  function automatic logic [39:0] meta_line_of(int n, logic [39:0] a);
    longint j;
    j = longint'(a - surf_base(n)) >> 10;
    return {surf_table[n][`THB_SURF_META_MSB:`THB_SURF_META_LSB], 8'h0} + 40'((j >> 7) * 256) +
        40'(SLICE * 64);
  endfunction

  function automatic int find_way(int s, logic [21:0] tag);
    for (int w = 0; w < WAYS; w++) if (present(s, w) && c_tag[s][w] == tag) return w;
    return -1;
  endfunction

  function automatic int free_way(int s);
    for (int w = 0; w < WAYS; w++) if (!present(s, w)) return w;
    return -1;
  endfunction

  task automatic install(logic [39:0] a, bit dirty, bit pending);
    int s, w;
    s = a[18:10];
    if (find_way(s, tag_of(a)) >= 0) return;
    w = free_way(s);
    if (w < 0) return;
    c_tag[s][w] = tag_of(a);
    c_valid[s][w] = !pending;
    c_dirty[s][w] = dirty && !pending;
    c_pending[s][w] = pending;
    c_resolve[s][w] = cycle + $urandom_range(40, 600);
    c_managed[s][w] = (surface_of(a) >= 0);
    c_raw_mark[s][w] = 1'b0;
    c_store_raw[s][w] = 1'b0;
  endtask

  function automatic logic [39:0] random_line();
    logic [39:0] a;
    a = {21'($urandom_range(0, WINDOW_HI - 1)), 9'($urandom), 2'b00, 1'($urandom), 7'b0};
    a[9:8] = slice_of(a) ^ 2'(SLICE);
    return a;
  endfunction

  task automatic populate();
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        c_valid[s][w] = 1'b0;
        c_dirty[s][w] = 1'b0;
        c_pending[s][w] = 1'b0;
        c_managed[s][w] = 1'b0;
        c_raw_mark[s][w] = 1'b0;
        c_store_raw[s][w] = 1'b0;
        c_tag[s][w] = 22'($urandom);
      end
    end
    for (int i = 0; i < 3000; i++) begin
      logic [39:0] a;
      bit dirty, pending;
      a = random_line();
      dirty = ($urandom_range(0, 99) < 40);
      pending = ($urandom_range(0, 99) < 3);
      install(a, dirty, pending);
      if (surface_of(a) >= 0) install(a ^ 40'h80, dirty, pending);
    end
  endtask

  task automatic setup_surfaces();
    code_of.delete();
    for (int n = 0; n < 16; n++) begin
      logic [SURF_W-1:0] e;
      e = '0;
      e[`THB_SURF_ENABLE] = (n < 4);
      e[`THB_SURF_COMPRESS] = 1'b1;
      e[`THB_SURF_BASE_MSB:`THB_SURF_BASE_LSB] = 24'(n * 8 + $urandom_range(0, 3));
      e[`THB_SURF_PITCH_MSB:`THB_SURF_PITCH_LSB] = 12'($urandom_range(1, 16));
      e[`THB_SURF_HEIGHT_MSB:`THB_SURF_HEIGHT_LSB] = 12'($urandom_range(1, 20));
      e[`THB_SURF_META_MSB:`THB_SURF_META_LSB] = 32'h0010_0000 + 32'(n * 32'h100);
      surf_table[n] = e;
    end
  endtask

  function automatic bit lines_present(logic [39:0] block);
    int s;
    s = block[18:10];
    return (find_way(s, tag_of(block)) >= 0) || (find_way(s, tag_of(block | 40'h80)) >= 0);
  endfunction

  // ===========================================================================
  // Reference selection of the command
  // ===========================================================================

  logic [2:0] cmd_op;
  logic [39:0] cmd_start;
  logic [39:0] cmd_end;
  int cmd_surface;

  function automatic bit in_range(logic [39:0] a, bit whole_block);
    logic [39:0] lo, hi;
    lo = whole_block ? {a[39:8], 8'h0} : {a[39:7], 7'h0};
    hi = lo + (whole_block ? 40'd256 : 40'd128);
    return (lo < cmd_end) && (hi > cmd_start);
  endfunction

  // Lines the command must act on, for a present line
  function automatic bit selected(logic [39:0] a, bit managed);
    case (cmd_op)
      `THB_MAINT_FLUSH_RANGE, `THB_MAINT_INVAL_RANGE: return in_range(a, managed);
      `THB_MAINT_FLUSH_ALL, `THB_MAINT_INVAL_ALL: return 1'b1;
      `THB_MAINT_FAST_CLEAR: return in_surface(cmd_surface, a);
      `THB_MAINT_DECOMPRESS: return managed && in_range(a, 1'b1);
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [2:0] action_of(logic [2:0] op);
    case (op)
      `THB_MAINT_FLUSH_RANGE, `THB_MAINT_FLUSH_ALL: return 3'b011;
      `THB_MAINT_INVAL_RANGE, `THB_MAINT_INVAL_ALL, `THB_MAINT_FAST_CLEAR: return 3'b010;
      `THB_MAINT_DECOMPRESS: return 3'b101;
      default: return 3'b000;
    endcase
  endfunction

  // ===========================================================================
  // Tag pipeline, WBB, metadata cache and client models
  // ===========================================================================

  typedef struct {
    logic [1:0]  kind;
    logic [8:0]  set;
    logic [3:0]  way;
    logic [21:0] tag;
    logic [2:0]  action;
    logic [39:0] addr;
    longint      due;
  } op_t;

  typedef struct {
    logic [6:0] id;
    bit         err;
    longint     due;
  } wdone_t;

  op_t           pipe                [   $];
  wdone_t        wdone_q             [   $];
  bit            wbb_busy            [ WBB];
  bit            wbb_engine          [ WBB];
  int            engine_writes_owed;
  bit            engine_write_failed;
  int            error_rate;
  int            ready_rate;
  bit            probed              [SETS];
  int            ops_granted;
  int            busy_results;
  logic   [39:0] blocks_seen         [logic  [39:0]];
  logic   [39:0] codes_seen          [   $];
  int            meta_ops;
  logic   [ 1:0] meta_op_seen;
  int            meta_done_delay;
  bit            meta_pending;
  bit            meta_fail_next;
  bit            meta_fail;
  int            surface_traffic;
  int            parked_left;
  logic   [39:0] held_requests       [   $];
  bit            hold_seen;
  bit            hold_dropped;
  bit            in_command;
  bit            done_seen;
  bit            err_seen;
  longint        cleared_lines       [logic  [39:0]];

  function automatic int alloc_wbb();
    int start;
    start = $urandom_range(0, WBB - 1);
    for (int i = 0; i < WBB; i++) begin
      int id;
      id = (start + i) % WBB;
      if (!wbb_busy[id]) return id;
    end
    return -1;
  endfunction

  task automatic queue_write(int id, bit engine);
    wdone_t d;
    wbb_busy[id] = 1'b1;
    wbb_engine[id] = engine;
    d.id = 7'(id);
    d.err = ($urandom_range(0, 999) < error_rate);
    d.due = cycle + $urandom_range(5, 300);
    wdone_q.push_back(d);
    if (engine) begin
      engine_writes_owed++;
      if (d.err) engine_write_failed = 1'b1;
    end
  endtask

  task automatic model_reset();
    pipe.delete();
    wdone_q.delete();
    for (int i = 0; i < WBB; i++) begin
      wbb_busy[i]   = 1'b0;
      wbb_engine[i] = 1'b0;
    end
    engine_writes_owed = 0;
    meta_pending = 1'b0;
  endtask

  // Operation at the decide stage
  task automatic decide(op_t op);
    int s, w;
    s = op.set;
    s_walk_rsp_valid <= 1'b1;
    s_walk_rsp_kind <= op.kind;
    s_walk_rsp_set <= op.set;
    s_walk_rsp_addr <= op.addr;
    s_walk_rsp_status <= STATUS_DONE;
    s_walk_rsp_write <= 1'b0;
    s_walk_rsp_wbb <= 7'($urandom);
    s_walk_rsp_entries <= {WAYS * TE_W{1'bx}};
    case (op.kind)
      KIND_PROBE: begin
        logic [WAYS*TE_W-1:0] row;
        for (int i = 0; i < WAYS; i++) row[i*TE_W+:TE_W] = entry_of(s, i);
        s_walk_rsp_entries <= row;
        probed[s] = 1'b1;
      end
      KIND_LINE: begin
        w = op.way;
        if (!present(s, w) || c_tag[s][w] != op.tag) begin
          s_walk_rsp_status <= STATUS_SKIP;
        end else if (c_pending[s][w]) begin
          s_walk_rsp_status <= STATUS_BUSY;
          busy_results++;
        end else begin
          logic [39:0] a;
          a = addr_of(c_tag[s][w], op.set);
          if (!selected(a, c_managed[s][w]))
            fail($sformatf("line %h acted on outside the command", a));
          if (cmd_op == `THB_MAINT_FAST_CLEAR && !(m_hold_valid && m_hold_surface == 4'(cmd_surface)))
            fail("fast clear invalidates without the hold");
          if (op.action[0] && c_dirty[s][w]) begin
            int id;
            id = alloc_wbb();
            if (id < 0) begin
              s_walk_rsp_status <= STATUS_BUSY;
              busy_results++;
              return;
            end
            queue_write(id, 1'b1);
            s_walk_rsp_write <= 1'b1;
            s_walk_rsp_wbb   <= 7'(id);
            c_dirty[s][w] = 1'b0;
            if (op.action[2]) begin
              code_of[{a[39:8], 8'h0}] = CODE_RAW;
              c_store_raw[s][w] = 1'b0;
            end
          end
          if (op.action[1]) begin
            c_valid[s][w] = 1'b0;
            c_dirty[s][w] = 1'b0;
          end
        end
      end
      KIND_BLOCK: begin
        logic [39:0] b;
        int w0, w1;
        b = op.addr;
        blocks_seen[b] = b;
        if (b[7:0] != 0 || slice_of(b) != 2'(SLICE))
          fail($sformatf("block %h not of the slice", b));
        w0 = find_way(s, tag_of(b));
        w1 = find_way(s, tag_of(b | 40'h80));
        if ((w0 >= 0 && c_pending[s][w0]) || (w1 >= 0 && c_pending[s][w1])) begin
          s_walk_rsp_status <= STATUS_BUSY;
          busy_results++;
        end else if (surface_of(b) < 0 || !code_of.exists(b) || code_of[b] == CODE_RAW) begin
          // unmanaged or already raw
        end else if (w0 >= 0 || w1 >= 0) begin
          if (w0 >= 0) begin
            c_dirty[s][w0] = 1'b1;
            c_store_raw[s][w0] = 1'b1;
          end
          if (w1 >= 0) begin
            c_dirty[s][w1] = 1'b1;
            c_store_raw[s][w1] = 1'b1;
          end
        end else begin
          int free_ways;
          free_ways = 0;
          for (int i = 0; i < WAYS; i++) if (!present(s, i)) free_ways++;

          // Make room as the slice would, by evicting settled ways
          for (int i = 0; i < WAYS && free_ways < 2; i++) begin
            if (present(s, i) && !c_pending[s][i]) begin
              if (c_dirty[s][i]) begin
                int id;
                id = alloc_wbb();
                if (id < 0) continue;
                queue_write(id, 1'b0);
                if (c_store_raw[s][i]) code_of[addr_of(c_tag[s][i], 9'(s))&~40'hFF] = CODE_RAW;
              end
              c_valid[s][i] = 1'b0;
              c_dirty[s][i] = 1'b0;
              free_ways++;
            end
          end
          if (free_ways < 2) begin
            s_walk_rsp_status <= STATUS_BUSY;
            busy_results++;
          end else begin
            install(b, 1'b0, 1'b1);
            install(b | 40'h80, 1'b0, 1'b1);
            c_raw_mark[s][find_way(s, tag_of(b))] = 1'b1;
            c_raw_mark[s][find_way(s, tag_of(b|40'h80))] = 1'b1;
            c_store_raw[s][find_way(s, tag_of(b))] = 1'b1;
            c_store_raw[s][find_way(s, tag_of(b|40'h80))] = 1'b1;
          end
        end
      end
      default: fail("unknown operation kind");
    endcase
  endtask

  // Client activity: write hits, partial writes that refetch, fills ending
  task automatic client_step();
    for (int k = 0; k < 2; k++) begin
      int s, w;
      logic [39:0] a;
      s = $urandom_range(0, SETS - 1);
      w = $urandom_range(0, WAYS - 1);
      if (!c_valid[s][w] || c_pending[s][w]) continue;
      a = addr_of(c_tag[s][w], 9'(s));
      if (m_hold_valid && surface_of(a) == int'(m_hold_surface)) begin
        held_requests.push_back(a);
        continue;
      end
      if ($urandom_range(0, 7) == 0) begin
        c_pending[s][w] = 1'b1;
        c_resolve[s][w] = cycle + $urandom_range(20, 400);
      end else begin
        c_dirty[s][w] = 1'b1;
      end
    end
  endtask

  task automatic resolve_step();
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (c_pending[s][w] && c_resolve[s][w] <= cycle) begin
          c_pending[s][w] = 1'b0;
          c_valid[s][w] = 1'b1;
          c_dirty[s][w] = c_raw_mark[s][w] || ($urandom_range(0, 1) == 1);
          c_raw_mark[s][w] = 1'b0;
          c_store_raw[s][w] = 1'b0;
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      m_walk_ready <= 1'b0;
      m_meta_ready <= 1'b0;
      m_code_ready <= 1'b0;
      s_walk_rsp_valid <= 1'b0;
      s_wdone_valid <= 1'b0;
      s_meta_done <= 1'b0;
      s_meta_err <= 1'b0;
    end else begin
      // Responses and decide
      s_walk_rsp_valid <= 1'b0;
      if (pipe.size() > 0 && pipe[0].due <= cycle) decide(pipe.pop_front());

      // Grants at the maintenance slot
      if (m_walk_valid && m_walk_ready) begin
        op_t op;
        op.kind = m_walk_kind;
        op.set = m_walk_set;
        op.way = m_walk_way;
        op.tag = m_walk_tag;
        op.action = m_walk_action;
        op.addr = m_walk_addr;
        op.due = cycle + PIPE_LATENCY;
        ops_granted++;
        if (!in_command) fail("operation outside a command");
        if (op.kind == KIND_LINE && op.action != action_of(cmd_op))
          fail($sformatf("action %b for op %0d", op.action, cmd_op));
        if (op.kind == KIND_BLOCK && cmd_op != `THB_MAINT_DECOMPRESS) fail("block operation");
        if (cmd_op == `THB_MAINT_FAST_CLEAR && parked_left != 0)
          fail("fast clear walks while requests parked before it wait");
        pipe.push_back(op);
      end
      m_walk_ready  <= ($urandom_range(0, 99) < ready_rate);

      // Write responses, some from client writes
      s_wdone_valid <= 1'b0;
      if (wdone_q.size() > 0) begin
        int pick;
        pick = $urandom_range(0, wdone_q.size() - 1);
        if (wdone_q[pick].due <= cycle) begin
          wdone_t d;
          d = wdone_q[pick];
          wdone_q.delete(pick);
          s_wdone_valid <= 1'b1;
          s_wdone_id <= d.id;
          s_wdone_err <= d.err;
          wbb_busy[d.id] = 1'b0;
          if (wbb_engine[d.id]) engine_writes_owed--;
          wbb_engine[d.id] = 1'b0;
        end
      end
      if ($urandom_range(0, 19) == 0) begin
        int id;
        id = alloc_wbb();
        if (id >= 0) queue_write(id, 1'b0);
      end

      if (in_command) begin
        client_step();
        if (cycle % 16 == 0) resolve_step();
      end

      // Metadata cache. A FLUSH can end with a failed write-back.
      s_meta_done <= 1'b0;
      s_meta_err  <= 1'b0;
      if (m_meta_valid && m_meta_ready) begin
        meta_ops++;
        meta_op_seen = m_meta_op;
        meta_pending = 1'b1;
        meta_done_delay = $urandom_range(0, 40);
        meta_fail = meta_fail_next && (m_meta_op == 2'd1);
        if (meta_fail) meta_fail_next = 1'b0;
      end else if (meta_pending) begin
        if (meta_done_delay == 0) begin
          s_meta_done <= 1'b1;
          s_meta_err  <= meta_fail;
          if (meta_fail) engine_write_failed = 1'b1;
          meta_pending = 1'b0;
        end else begin
          meta_done_delay--;
        end
      end
      m_meta_ready <= ($urandom_range(0, 3) == 0);

      if (m_code_valid && m_code_ready) begin
        if (m_code_op != 2'd2) fail("code operation is not CLEAR_LINE");
        if (!s_surface_idle || surface_traffic != 0)
          fail("codes written before the surface is idle");
        if (!(m_hold_valid && m_hold_surface == 4'(cmd_surface)))
          fail("codes written without the hold");
        for (int s = 0; s < SETS; s++)
        for (int w = 0; w < WAYS; w++)
        if (present(s, w) && in_surface(cmd_surface, addr_of(c_tag[s][w], 9'(s))))
          fail("codes written while a line of the surface is cached");
        codes_seen.push_back(m_code_addr);
        cleared_lines[m_code_addr] = cycle;
      end
      m_code_ready <= ($urandom_range(0, 2) != 0);

      // Evictions of the surface started before the hold
      if (surface_traffic > 0 && $urandom_range(0, 30) == 0) surface_traffic--;
      s_surface_idle <= (surface_traffic == 0);

      // Requests parked before a fast clear replay while every new request
      // is held
      if (parked_left > 0 && m_hold_valid && !m_hold_all)
        fail("parked requests replay without the full hold");
      if (parked_left > 0 && m_hold_valid && $urandom_range(0, 20) == 0) parked_left--;
      s_park_idle <= (parked_left == 0);

      // Hold
      if (m_hold_valid) hold_seen = 1'b1;
      if (hold_seen && !m_hold_valid && !hold_dropped) begin
        hold_dropped = 1'b1;
        foreach (held_requests[i]) begin
          if (!cleared_lines.exists(meta_line_of(cmd_surface, held_requests[i])))
            fail($sformatf("held request %h released before its code is CLEAR", held_requests[i]));
        end
      end

      if (m_maint_done) begin
        if (done_seen) fail("second done");
        done_seen = 1'b1;
        err_seen  = m_maint_err;
        if (engine_writes_owed != 0)
          fail($sformatf("done with %0d writes owed", engine_writes_owed));
        if (meta_pending) fail("done before the metadata cache finished");
      end else if (m_maint_err) begin
        fail("error without done");
      end
    end
  end

  always @(*) s_surf_entry = surf_table[m_surf_index];

  // ===========================================================================
  // Commands
  // ===========================================================================

  task automatic do_reset(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    model_reset();
    rst_n <= 1'b1;
    @(posedge clk);
    if (!s_maint_ready) fail("not ready after reset");
    if (m_walk_valid || m_code_valid || m_meta_valid || m_hold_valid || m_maint_done)
      fail("request after reset");
  endtask

  // Returns 0 when the command was cut by a reset
  task automatic run_command(logic [2:0] op, logic [39:0] start_addr, logic [39:0] end_addr,
                             int surface, int reset_after);
    longint begin_cycle;
    logic [39:0] expected_codes[$];
    logic [39:0] expected_blocks[logic [39:0]];
    bit cut;

    cmd_op = op;
    cmd_start = start_addr;
    cmd_end = end_addr;
    cmd_surface = surface;
    for (int s = 0; s < SETS; s++) probed[s] = 1'b0;
    ops_granted  = 0;
    busy_results = 0;
    blocks_seen.delete();
    codes_seen.delete();
    cleared_lines.delete();
    held_requests.delete();
    meta_ops = 0;
    hold_seen = 1'b0;
    hold_dropped = 1'b0;
    done_seen = 1'b0;
    engine_write_failed = 1'b0;
    surface_traffic = (op == `THB_MAINT_FAST_CLEAR) ? $urandom_range(0, 4) : 0;
    parked_left = (op == `THB_MAINT_FAST_CLEAR) ? $urandom_range(0, 3) : 0;

    // Reference lists
    if (op == `THB_MAINT_FAST_CLEAR) begin
      longint lines;
      lines = (surf_blocks(surface) + 511) / 512;
      for (longint k = 0; k < lines; k++)
      expected_codes.push_back(
          {surf_table[surface][`THB_SURF_META_MSB:`THB_SURF_META_LSB], 8'h0} +
                                 40'(k * 256 + SLICE * 64));
    end
    if (op == `THB_MAINT_DECOMPRESS) begin
      for (logic [39:0] a = {start_addr[39:8], 8'h0}; a < end_addr; a += 256)
      if (slice_of(a) == 2'(SLICE)) expected_blocks[a] = a;
    end

    in_command = 1'b1;
    s_maint_valid <= 1'b1;
    s_maint_op <= op;
    s_maint_start <= start_addr;
    s_maint_end <= end_addr;
    s_maint_surface <= 4'(surface);
    do @(posedge clk); while (!s_maint_ready);
    s_maint_valid <= 1'b0;
    s_maint_start <= 40'($urandom);
    @(posedge clk);
    if (op == `THB_MAINT_FAST_CLEAR && !m_hold_valid) fail("no hold after the command is taken");

    begin_cycle = cycle;
    cut = 1'b0;
    while (!done_seen) begin
      @(posedge clk);
      if (reset_after > 0 && cycle - begin_cycle == reset_after) begin
        cut = 1'b1;
        break;
      end
      if (cycle - begin_cycle > COMMAND_LIMIT) $fatal(1, "command %0d did not finish", op);
    end
    if (cut) begin
      $display("cycle %0d: reset in the middle of op %0d", cycle, op);
      do_reset($urandom_range(1, 4));
      in_command = 1'b0;
      return;
    end
    in_command = 1'b0;
    @(posedge clk);

    // Outcome
    if (!s_maint_ready || busy) fail("not idle after done");
    if (err_seen != (engine_write_failed || op == 0 || op == 7))
      fail($sformatf("error flag %0d, expected %0d", err_seen, engine_write_failed));
    if (op == 0 || op == 7) begin
      if (ops_granted != 0) fail("a reserved command walked the cache");
      return;
    end
    for (int s = 0; s < SETS; s++) if (!probed[s]) fail($sformatf("set %0d never probed", s));
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        logic [39:0] a;
        if (!present(s, w)) continue;
        a = addr_of(c_tag[s][w], 9'(s));
        // Client writes after the walk may leave decompressed blocks dirty again
        if (op != `THB_MAINT_DECOMPRESS && selected(a, c_managed[s][w]))
          fail($sformatf("line %h left by op %0d", a, op));
      end
    end
    if (op == `THB_MAINT_DECOMPRESS) begin
      foreach (expected_blocks[b]) begin
        if (!blocks_seen.exists(b)) fail($sformatf("block %h not visited", b));
        if (code_of.exists(b) && code_of[b] != CODE_RAW && surface_of(b) >= 0)
          fail($sformatf("block %h not raw", b));
      end
      foreach (blocks_seen[b])
      if (!expected_blocks.exists(b)) fail($sformatf("block %h outside", b));
    end
    // Flushes and decompress write the metadata back, invalidate all drops it
    if (op == `THB_MAINT_INVAL_RANGE || op == `THB_MAINT_FAST_CLEAR) begin
      if (meta_ops != 0) fail($sformatf("metadata maintenance on op %0d", op));
    end else begin
      if (meta_ops != 1) fail("metadata maintenance not sent once");
      if (meta_op_seen != ((op == `THB_MAINT_INVAL_ALL) ? 2'd2 : 2'd1)) fail("metadata op");
    end
    if (op == `THB_MAINT_FAST_CLEAR) begin
      if (codes_seen.size() != expected_codes.size())
        fail($sformatf("%0d CLEAR_LINE, expected %0d", codes_seen.size(), expected_codes.size()));
      foreach (expected_codes[i])
      if (i < codes_seen.size() && codes_seen[i] != expected_codes[i])
        fail($sformatf("CLEAR_LINE %h, expected %h", codes_seen[i], expected_codes[i]));
      if (!hold_dropped) fail("hold not released");
      foreach (held_requests[i]) code_of[{held_requests[i][39:8], 8'h0}] = CODE_CLEAR;
    end else if (hold_seen) begin
      fail("hold outside a fast clear");
    end
    $display("cycle %0d: op %0d done in %0d cycles, %0d operations, %0d busy, %0d held requests",
             cycle, op, cycle - begin_cycle, ops_granted, busy_results, held_requests.size());
  endtask

  // Random range in the populated window
  task automatic random_range(output logic [39:0] start_addr, output logic [39:0] end_addr);
    start_addr = {21'($urandom_range(0, WINDOW_HI - 1)), 19'($urandom)} & ~40'h7F;
    end_addr   = start_addr + 40'({$urandom_range(0, 2048), 7'h0});
    if ($urandom_range(0, 9) == 0) end_addr = start_addr;
  endtask

  // Compressed codes for some blocks of the enabled surfaces
  task automatic compress_some();
    for (int n = 0; n < 4; n++) begin
      for (longint g = 0; g < surf_blocks(n); g++) begin
        logic [39:0] b;
        b = surf_base(n) + 40'(g * 256);
        if (slice_of(b) == 2'(SLICE) && surface_of(b) == n)
          code_of[b] = ($urandom_range(0, 2) == 0) ? CODE_RAW : 4'($urandom_range(1, 7));
      end
    end
  endtask

  logic [2:0] meta_fail_ops[3] = '{
      `THB_MAINT_FLUSH_ALL, `THB_MAINT_FLUSH_RANGE, `THB_MAINT_DECOMPRESS
  };

  initial begin
    int seed;
    seed = 1;
    if (!$value$plusargs("seed=%d", seed)) void'($value$plusargs("verilator+seed+%d", seed));
    void'($urandom(seed));

    s_maint_valid = 1'b0;
    s_maint_op = '0;
    s_maint_start = '0;
    s_maint_end = '0;
    s_maint_surface = '0;
    s_walk_rsp_kind = '0;
    s_walk_rsp_set = '0;
    s_walk_rsp_addr = '0;
    s_walk_rsp_status = '0;
    s_walk_rsp_entries = '0;
    s_walk_rsp_write = 1'b0;
    s_walk_rsp_wbb = '0;
    s_wdone_id = '0;
    s_wdone_err = 1'b0;
    meta_fail_next = 1'b0;
    meta_fail = 1'b0;
    s_surface_idle = 1'b1;
    s_park_idle = 1'b1;
    parked_left = 0;
    in_command = 1'b0;
    error_rate = 0;
    ready_rate = 50;
    setup_surfaces();
    populate();
    compress_some();
    do_reset(3);

    for (int c = 0; c < COMMANDS; c++) begin
      logic [2:0] op;
      logic [39:0] start_addr, end_addr;
      int surface, reset_after;

      // Directed order first, then random
      op = (c < 7) ? 3'(c + 1) : 3'($urandom_range(1, 6));
      if (c == 6) op = 3'd0;
      if (c == 7) op = 3'd7;
      error_rate = (c % 3 == 2) ? 20 : 0;
      meta_fail_next = (c % 3 == 2) && ($urandom_range(0, 3) == 0);
      ready_rate = $urandom_range(30, 100);
      surface = $urandom_range(0, 3);
      random_range(start_addr, end_addr);
      if (op == `THB_MAINT_DECOMPRESS) begin
        start_addr = surf_base(surface) + 40'({$urandom_range(0, 63), 7'h0});
        end_addr   = start_addr + 40'({$urandom_range(0, 600), 7'h0});
      end
      reset_after = (c >= 8 && $urandom_range(0, 5) == 0) ? $urandom_range(5, 3000) : 0;

      populate();
      if (c % 5 == 4) compress_some();
      run_command(op, start_addr, end_addr, surface, reset_after);
    end

    // Large surface: count of CLEAR_LINE operations
    surf_table[5][`THB_SURF_ENABLE] = 1'b1;
    surf_table[5][`THB_SURF_BASE_MSB:`THB_SURF_BASE_LSB] = 24'h00_0100;
    surf_table[5][`THB_SURF_PITCH_MSB:`THB_SURF_PITCH_LSB] = 12'd300;
    surf_table[5][`THB_SURF_HEIGHT_MSB:`THB_SURF_HEIGHT_LSB] = 12'd201;
    run_command(`THB_MAINT_FAST_CLEAR, '0, '0, 5, 0);

    // Walk rate with every slot granted
    ready_rate = 100;
    error_rate = 0;
    run_command(`THB_MAINT_INVAL_RANGE, 40'h0, 40'h0, 0, 0);
    populate();
    run_command(`THB_MAINT_FLUSH_ALL, '0, '0, 0, 0);

    // Every command that flushes the metadata cache reports its failed
    // write-back
    foreach (meta_fail_ops[i]) begin
      logic [39:0] start_addr, end_addr;
      meta_fail_next = 1'b1;
      random_range(start_addr, end_addr);
      if (meta_fail_ops[i] == `THB_MAINT_DECOMPRESS) begin
        start_addr = surf_base(1) + 40'({$urandom_range(0, 63), 7'h0});
        end_addr   = start_addr + 40'({$urandom_range(0, 600), 7'h0});
      end
      populate();
      run_command(meta_fail_ops[i], start_addr, end_addr, 1, 0);
      if (meta_fail_next || !err_seen)
        fail($sformatf("op %0d: failed metadata write-back not reported", meta_fail_ops[i]));
    end

    repeat (20) @(posedge clk);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
