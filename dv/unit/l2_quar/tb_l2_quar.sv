// =============================================================================
// tb_l2_quar.sv
// Unit testbench for the slice quarantine table
// =============================================================================

`include "thb_defs.vh"

module tb_l2_quar;

  // ===========================================================================
  // Parameters and DUT
  // ===========================================================================

  localparam ENTRIES = 16;
  localparam ENTRY_W = 35;
  localparam WBB_ENTRIES = 128;
  localparam POOL = 40;
  localparam WATCHDOG_CYCLES = 400000;

  logic                       clk;
  logic                       rst_n;
  logic                       wbb_wr_valid;
  logic [                6:0] wbb_wr_id;
  logic                       wbb_wr_managed;
  logic                       wdone_valid;
  logic [                6:0] wdone_id;
  logic [               39:0] wdone_addr;
  logic                       wdone_err;
  logic                       set_valid;
  logic [               39:0] set_addr;
  logic                       lost_valid;
  logic                       lost_ready;
  logic [               39:0] lost_addr;
  logic [               39:0] look_addr;
  logic                       look_hit;
  logic [               39:0] look_req_addr;
  logic                       look_req_hit;
  logic                       look_req_set_hit;
  logic [        ENTRIES-1:0] quar_valid;
  logic                       quar_whole;
  logic [ENTRIES*ENTRY_W-1:0] quar_entry;
  logic                       clear_valid;
  logic [        ENTRIES-1:0] clear_entries;
  logic                       clear_whole;
  logic                       evt_valid;
  logic [     `THB_EVT_W-1:0] evt_data;

  thb_l2_quar u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_wbb_wr_valid  (wbb_wr_valid),
      .s_wbb_wr_id     (wbb_wr_id),
      .s_wbb_wr_managed(wbb_wr_managed),
      .s_wdone_valid   (wdone_valid),
      .s_wdone_id      (wdone_id),
      .s_wdone_addr    (wdone_addr),
      .s_wdone_err     (wdone_err),
      .s_set_valid     (set_valid),
      .s_set_addr      (set_addr),
      .s_lost_valid    (lost_valid),
      .s_lost_ready    (lost_ready),
      .s_lost_addr     (lost_addr),
      .look_addr       (look_addr),
      .look_hit        (look_hit),
      .look_req_addr   (look_req_addr),
      .look_req_hit    (look_req_hit),
      .look_req_set_hit(look_req_set_hit),
      .m_quar_valid    (quar_valid),
      .m_quar_whole    (quar_whole),
      .m_quar_entry    (quar_entry),
      .s_clear_valid   (clear_valid),
      .s_clear_entries (clear_entries),
      .s_clear_whole   (clear_whole),
      .m_evt_valid     (evt_valid),
      .m_evt_data      (evt_data)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // Entries as written in the interface datasheet: kind and the address bits
  // that name the line, the 256-byte block or the set (A[18:10]).
  typedef struct {
    bit        is_set;
    bit        is_block;
    bit [39:0] addr;
  } entry_t;

  entry_t model_q[$];
  bit     model_whole;
  bit     model_managed [WBB_ENTRIES];
  int     model_events;
  int     dut_events;
  int     errors = 0;
  int     hits = 0;
  int     misses = 0;
  int     overflows = 0;
  int     kept_with_clear = 0;
  int     req_hits = 0;
  int     req_set_hits = 0;
  int     cycles = 0;
  int     lost_taken = 0;
  int     lost_waits = 0;
  int     lost_early_hits = 0;

  // A lost line is taken when the table has no lost line waiting. It is
  // quarantined from the next cycle and enters the table as a line entry in
  // the first cycle without a failed write.
  bit          model_lost;
  logic [39:0] model_lost_addr;
  bit          lost_accepted;

  logic [39:0] pool [POOL];

  function automatic bit covers(entry_t e, logic [39:0] a);
    if (e.is_set) return e.addr[18:10] == a[18:10];
    if (e.is_block) return e.addr[39:8] == a[39:8];
    return e.addr[39:7] == a[39:7];
  endfunction

  // Writes and atomics fail on line and block entries and in whole mode
  function automatic bit model_req_hit(logic [39:0] a);
    if (model_whole) return 1'b1;
    if (model_lost && (model_lost_addr[39:7] == a[39:7])) return 1'b1;
    foreach (model_q[i]) if (!model_q[i].is_set && covers(model_q[i], a)) return 1'b1;
    return 1'b0;
  endfunction

  // Misses of the tag pipeline fail on set entries and in whole mode
  function automatic bit model_req_set_hit(logic [39:0] a);
    if (model_whole) return 1'b1;
    foreach (model_q[i]) if (model_q[i].is_set && covers(model_q[i], a)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit model_hit(logic [39:0] a);
    if (model_whole) return 1'b1;
    if (model_lost && (model_lost_addr[39:7] == a[39:7])) return 1'b1;
    foreach (model_q[i]) if (covers(model_q[i], a)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [ENTRY_W-1:0] pack(entry_t e);
    return {e.addr[39:7], e.is_block, e.is_set};
  endfunction

  // A line entry is already held when a line or block entry covers it. A
  // block entry is new unless a block entry holds it.
  function automatic bit line_held(logic [39:0] a, bit block);
    foreach (model_q[i]) begin
      if (!model_q[i].is_set && covers(model_q[i], a) && (model_q[i].is_block || !block)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit set_held(logic [39:0] a);
    foreach (model_q[i]) if (model_q[i].is_set && covers(model_q[i], a)) return 1'b1;
    return 1'b0;
  endfunction

  task automatic model_step();
    entry_t e;
    int     taken;
    bit     over;
    entry_t add_q[$];
    // Clears apply to the entries held before the edge, and a slot cleared
    // in this cycle takes a new entry
    if (clear_valid) begin
      for (int i = 0; i < ENTRIES; i++) begin
        if ((clear_whole || clear_entries[i]) && quar_valid[i]) begin
          int found;
          found = -1;
          foreach (model_q[k]) begin
            if (found < 0 && pack(model_q[k]) == quar_entry[i*ENTRY_W+:ENTRY_W]) found = k;
          end
          if (found < 0) begin
            errors++;
            $error("MISMATCH entry %0d %h is not in the model", i, quar_entry[i*ENTRY_W+:ENTRY_W]);
          end else begin
            model_q.delete(found);
          end
        end
      end
    end
    taken = 0;
    over = 1'b0;
    if (wdone_valid && wdone_err && !line_held(wdone_addr, model_managed[wdone_id])) begin
      e.is_set = 1'b0;
      e.is_block = model_managed[wdone_id];
      e.addr = {wdone_addr[39:7], 7'd0};
      if (model_q.size() + taken < ENTRIES) begin
        if (int'($countones(quar_valid)) + taken >= ENTRIES) kept_with_clear++;
        add_q.push_back(e);
        taken++;
      end else begin
        over = 1'b1;
      end
    end
    if (model_lost && (wdone_valid && wdone_err)) lost_waits++;
    if (model_lost && !(wdone_valid && wdone_err)) begin
      model_lost = 1'b0;
      if (!line_held(model_lost_addr, 1'b0)) begin
        e.is_set = 1'b0;
        e.is_block = 1'b0;
        e.addr = {model_lost_addr[39:7], 7'd0};
        if (model_q.size() + taken < ENTRIES) begin
          add_q.push_back(e);
          taken++;
        end else begin
          over = 1'b1;
        end
      end
    end else if (lost_valid && !model_lost) begin
      model_lost = 1'b1;
      model_lost_addr = lost_addr;
      lost_taken++;
    end
    if (set_valid && !set_held(set_addr)) begin
      e.is_set = 1'b1;
      e.is_block = 1'b0;
      e.addr = {set_addr[39:7], 7'd0};
      if (model_q.size() + taken < ENTRIES) begin
        if (int'($countones(quar_valid)) + taken >= ENTRIES) kept_with_clear++;
        add_q.push_back(e);
        taken++;
      end else begin
        over = 1'b1;
      end
    end
    foreach (add_q[i]) model_q.push_back(add_q[i]);
    if (over) begin
      overflows++;
      if (!model_whole) model_events++;
      model_whole = 1'b1;
    end else if (clear_valid && clear_whole) begin
      model_whole = 1'b0;
    end
    if (wbb_wr_valid) model_managed[wbb_wr_id] = wbb_wr_managed;
  endtask

  task automatic dump_table();
    foreach (model_q[k]) $display("  model %h", pack(model_q[k]));
    for (int i = 0; i < ENTRIES; i++) begin
      if (quar_valid[i]) $display("  table %0d %h", i, quar_entry[i*ENTRY_W+:ENTRY_W]);
    end
  endtask

  // Compare before the edge, then step the model
  always @(posedge clk) begin
    if (rst_n) begin
      cycles++;
      if (look_hit !== model_hit(look_addr)) begin
        errors++;
        dump_table();
        $error("MISMATCH lookup %h hit %b expected %b", look_addr, look_hit, model_hit(look_addr));
      end
      if (look_req_hit !== model_req_hit(look_req_addr)) begin
        errors++;
        $error("MISMATCH write lookup %h hit %b expected %b", look_req_addr, look_req_hit,
               model_req_hit(look_req_addr));
      end
      if (look_req_set_hit !== model_req_set_hit(look_req_addr)) begin
        errors++;
        $error("MISMATCH set lookup %h hit %b expected %b", look_req_addr, look_req_set_hit,
               model_req_set_hit(look_req_addr));
      end
      if (look_req_hit) req_hits++;
      if (look_req_set_hit && !model_whole) req_set_hits++;
      if (look_hit) hits++;
      else misses++;
      if (model_lost && (model_lost_addr[39:7] == look_addr[39:7]) && !model_whole) begin
        lost_early_hits++;
      end
      if (lost_ready !== !model_lost) begin
        errors++;
        $error("MISMATCH lost line ready %b expected %b", lost_ready, !model_lost);
      end
      lost_accepted = lost_valid && lost_ready;
      if (quar_whole !== model_whole) begin
        errors++;
        $error("MISMATCH whole %b expected %b", quar_whole, model_whole);
      end
      if (int'($countones(quar_valid)) != model_q.size()) begin
        errors++;
        $error("MISMATCH %0d entries expected %0d", $countones(quar_valid), model_q.size());
      end
      foreach (model_q[k]) begin
        bit found;
        found = 1'b0;
        for (int i = 0; i < ENTRIES; i++) begin
          if (quar_valid[i] && quar_entry[i*ENTRY_W+:ENTRY_W] == pack(model_q[k])) found = 1'b1;
        end
        if (!found) begin
          errors++;
          $error("MISMATCH model entry %h not in the table", pack(model_q[k]));
        end
      end
      if (evt_valid) begin
        dut_events++;
        if (evt_data[`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB] != `THB_EVT_QUARANTINE ||
            evt_data[`THB_EVT_SEV] != `THB_EVT_SEV_UNCORRECTED) begin
          errors++;
          $error("MISMATCH event %h", evt_data);
        end
      end
      model_step();
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  task automatic idle_inputs();
    wbb_wr_valid = 1'b0;
    wbb_wr_id = '0;
    wbb_wr_managed = 1'b0;
    wdone_valid = 1'b0;
    wdone_id = '0;
    wdone_addr = '0;
    wdone_err = 1'b0;
    set_valid = 1'b0;
    set_addr = '0;
    clear_valid = 1'b0;
    clear_entries = '0;
    clear_whole = 1'b0;
  endtask

  // The lost line source holds its line until it is taken
  task automatic drive_lost(int lost_pct);
    if (lost_valid && lost_accepted) lost_valid = 1'b0;
    lost_accepted = 1'b0;
    if (!lost_valid && ($urandom_range(0, 99) < lost_pct)) begin
      lost_valid = 1'b1;
      lost_addr  = pick_addr();
    end
  endtask

  function automatic logic [39:0] pick_addr();
    logic [39:0] a;
    a = pool[$urandom_range(0, POOL - 1)];
    // Neighbour line of the same block, or another line of the same set
    case ($urandom_range(0, 3))
      0: a[7] = !a[7];
      1: a[39:19] = 21'($urandom());
      default: ;
    endcase
    a[6:0] = 7'($urandom());
    return a;
  endfunction

  task automatic traffic(int count, int insert_pct, int clear_pct, bit clear_all);
    for (int n = 0; n < count; n++) begin
      @(negedge clk);
      idle_inputs();
      drive_lost(insert_pct / 2);
      look_addr = (lost_valid && $urandom_range(0, 3) == 0) ? lost_addr : pick_addr();
      look_req_addr = pick_addr();
      if ($urandom_range(0, 99) < 30) begin
        wbb_wr_valid = 1'b1;
        wbb_wr_id = 7'($urandom());
        wbb_wr_managed = 1'($urandom());
      end
      if ($urandom_range(0, 99) < insert_pct) begin
        wdone_valid = 1'b1;
        wdone_id = 7'($urandom());
        wdone_addr = pick_addr();
        wdone_err = ($urandom_range(0, 3) != 0);
      end
      if ($urandom_range(0, 99) < insert_pct / 2) begin
        set_valid = 1'b1;
        set_addr  = pick_addr();
      end
      if ($urandom_range(0, 99) < clear_pct) begin
        clear_valid = 1'b1;
        clear_entries = 16'($urandom()) & 16'($urandom());
        clear_whole = clear_all ? 1'b1 : ($urandom_range(0, 7) == 0);
      end
    end
    @(negedge clk);
    idle_inputs();
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("seed %0d", seed);
    for (int i = 0; i < POOL; i++) pool[i] = {$urandom(), 8'($urandom())};
    idle_inputs();
    lost_valid = 1'b0;
    lost_addr = '0;
    lost_accepted = 1'b0;
    look_addr = '0;
    look_req_addr = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    $display("case: sparse inserts and clears");
    traffic(3000, 5, 4, 1'b0);
    $display("case: fill to overflow, then clear whole");
    traffic(400, 60, 0, 1'b0);
    traffic(200, 0, 10, 1'b1);
    $display("case: both ports near full");
    traffic(4000, 30, 6, 1'b0);

    // Reset in the middle of traffic
    fork
      traffic(200, 40, 5, 1'b0);
      begin
        repeat (100) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    idle_inputs();
    lost_valid = 1'b0;
    lost_accepted = 1'b0;
    repeat (2) @(negedge clk);
    model_q.delete();
    model_lost = 1'b0;
    model_whole = 1'b0;
    foreach (model_managed[i]) model_managed[i] = 1'b0;
    model_events = 0;
    dut_events = 0;
    rst_n = 1'b1;
    traffic(2000, 20, 5, 1'b0);
    @(negedge clk);
    lost_valid = 1'b0;
    repeat (4) @(negedge clk);

    $display("%0d cycles, %0d hits, %0d misses, %0d overflows, %0d kept with a clear", cycles, hits,
             misses, overflows, kept_with_clear);
    $display("lost lines: %0d taken, %0d cycles behind a failed write, %0d hits before entry",
             lost_taken, lost_waits, lost_early_hits);
    if (hits == 0 || misses == 0 || overflows == 0 || kept_with_clear == 0 || req_hits == 0 ||
        req_set_hits == 0 || lost_taken == 0 || lost_waits == 0 || lost_early_hits == 0) begin
      $fatal(1, "FAIL a case did not run");
    end
    if (dut_events != model_events) begin
      $fatal(1, "FAIL %0d overflow events, expected %0d", dut_events, model_events);
    end
    if (errors != 0) $fatal(1, "FAIL %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "FAIL watchdog");
  end

endmodule
