// =============================================================================
// tb_l2_slice_meta_lost.svh
// Slice cases of failed and lost metadata line reads
// =============================================================================

  // ===========================================================================
  // Memory reads of one metadata line
  // ===========================================================================

  logic [39:0] watch_meta_line = '1;
  int          watch_meta_reads = 0;

  always @(posedge clk) begin
    if (rst_n && arvalid && arready && (araddr[39:6] == watch_meta_line[39:6])) begin
      watch_meta_reads++;
    end
  end

  function automatic int records_uncorrected();
    int n;
    n = 0;
    foreach (evt_heard[i]) if (evt_heard[i][`THB_EVT_SEV] == `THB_EVT_SEV_UNCORRECTED) n++;
    return n;
  endfunction

  function automatic bit quarantine_holds_line(logic [39:0] a);
    for (int e = 0; e < 16; e++) begin
      if (m_quar_valid[e] && (m_quar_entry[e*35+:35] == {a[39:7], 2'b00})) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Block fill after a failed metadata read
  // ===========================================================================

  // The metadata read of a block fails once, by an error response after the
  // retries or by a timeout. Its read fails, and the block is read again from
  // memory later. A sector write, flush and invalidate then leave memory with
  // the block and a code that decodes it.
  task automatic case_meta_fill_lost(bit timeout, logic [8:0] set);
    /*verilator no_inline_task*/
    logic [39:0] a;
    logic [39:0] code_line;
    int records;
    string how;
    how = timeout ? "timeout" : "SLVERR";
    $display("case: block fill after a failed metadata read (%s)", how);
    a = block_addr(2, 24, set);
    code_line = 40'(code_place(a) >> 7);
    void'(store_encoded(a, constant_block(2, 64'(set) * 64'd7919 + 64'd3)));
    maint_run(`THB_MAINT_FLUSH_ALL, 40'd0, 40'd0, 0, "flush all");
    maint_run(`THB_MAINT_INVAL_ALL, 40'd0, 40'd0, 0, "invalidate all");

    // One failed read of the metadata line
    evt_heard.delete();
    evt_listen = 1'b1;
    if (timeout) begin
      cfg_timeout = 16'd3;
      u_mem.inject_stall(code_line, 1'b0, 1, 1500);
    end else begin
      // The first read and its two retries
      u_mem.inject_error(code_line, 1'b0, 3, 2'b10);
    end
    error_blocks[a] = 1'b1;
    read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, a);
    wait_idle();
    error_blocks.delete(a);
    records = records_uncorrected();
    if (records != 1) begin
      show_heard();
      $fatal(1, "MISMATCH %0d uncorrected records of the failed metadata read, expected 1",
             records);
    end
    wait_cycles(2000);
    cfg_timeout = 16'd0;
    u_mem.clear_injections();
    records = evt_heard.size();

    // The block and a line of it read back
    read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, a);
    read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a + 40'd64);
    wait_idle();

    // One whole sector written, then the block leaves the L2
    write_full(3, `THB_MTYPE_AGENT, `THB_SIZE_32, a + 40'd32);
    wait_idle();
    maint_run(`THB_MAINT_FLUSH_ALL, 40'd0, 40'd0, 0, "flush all");
    maint_run(`THB_MAINT_INVAL_ALL, 40'd0, 40'd0, 0, "invalidate all");
    read(4, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, a);
    read(5, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, a);
    wait_idle();
    check_stored(a);
    if (evt_heard.size() != records) begin
      show_heard();
      $fatal(1, "MISMATCH %0d records after the failed metadata read, expected none",
             evt_heard.size() - records);
    end
    evt_listen = 1'b0;
  endtask

  // A write waiting on such a fill is kept, so the block is installed dirty
  // and poisoned as after a failed payload read, and its reads fail
  task automatic case_meta_fill_lost_write(logic [8:0] set);
    /*verilator no_inline_task*/
    logic [39:0] a;
    logic [39:0] code_line;
    $display("case: failed metadata read under a waiting write");
    a = block_addr(2, 26, set);
    code_line = 40'(code_place(a) >> 7);
    void'(store_encoded(a, constant_block(2, 64'(set) * 64'd104729 + 64'd11)));
    maint_run(`THB_MAINT_FLUSH_ALL, 40'd0, 40'd0, 0, "flush all");
    maint_run(`THB_MAINT_INVAL_ALL, 40'd0, 40'd0, 0, "invalidate all");
    u_mem.hold_read(code_line);
    u_mem.inject_error(code_line, 1'b0, 3, 2'b10);
    error_blocks[a] = 1'b1;
    read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a);
    write_partial(1, `THB_MTYPE_AGENT, `THB_SIZE_64, a + 40'd128);
    wait_cycles(300);
    u_mem.release_read(code_line);
    wait_idle();
    u_mem.clear_injections();
    read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, a);
    wait_idle();
  endtask

  // ===========================================================================
  // Metadata line that memory keeps failing
  // ===========================================================================

  localparam int META_LOST_FLUSH_BOUND = 20000;
  localparam int META_LOST_READ_LIMIT = 2 * (1 + 2);

  // Every read of one metadata line fails. Two blocks of it are written whole
  // and flushed: the flush ends with a failed write, the line is read a
  // bounded number of times and quarantined, and later reads of the blocks
  // fail.
  task automatic case_meta_line_lost(logic [1:0] resp);
    /*verilator no_inline_task*/
    logic [39:0] a[2];
    logic [39:0] code_line;
    logic [ 7:0] codes_before[64];
    int done_before;
    int err_before;
    longint start;
    $display("case: metadata line whose reads keep failing (resp %0d)", resp);
    a[0] = block_addr(2, 25, 9'd80);
    a[1] = block_addr(2, 25, 9'd81);
    code_line = 40'(code_place(a[0]) >> 7);
    if (40'(code_place(a[1]) >> 7) != code_line) begin
      $fatal(1, "MISMATCH blocks of the case are not in one metadata line");
    end
    for (int i = 0; i < 64; i++) codes_before[i] = u_mem.backdoor_read(code_line + 40'(i));

    u_mem.inject_error(code_line, 1'b0, 1000000, resp);
    cfg_timeout = 16'd4;
    watch_meta_line = code_line;
    watch_meta_reads = 0;
    write_block(0, a[0], 2);
    write_block(1, a[1], 1);
    wait_idle();

    // Flush all, which ends with a failed write
    settle_done();
    done_before = maint_done_count;
    err_before = maint_err_count;
    start = cycle;
    maint_issue(`THB_MAINT_FLUSH_ALL, 40'd0, 40'd0, 0);
    while (maint_done_count == done_before) begin
      @(posedge clk);
      if (cycle - start > META_LOST_FLUSH_BOUND) begin
        $fatal(1, "MISMATCH flush all not done in %0d cycles, %0d reads of the metadata line",
               META_LOST_FLUSH_BOUND, watch_meta_reads);
      end
    end
    $display("flush all done in %0d cycles, %0d reads of the metadata line", cycle - start,
             watch_meta_reads);
    if (maint_err_count != err_before + 1) begin
      $fatal(1, "MISMATCH flush all over a lost metadata line ended without a failed write");
    end
    maint_err_count = err_before;
    wait_cycles(20);
    if (!quarantine_holds_line(code_line)) begin
      $fatal(1, "MISMATCH metadata line %h not in the quarantine table", code_line);
    end

    // Later reads of the blocks fail without reading the line
    error_blocks[a[0]] = 1'b1;
    error_blocks[a[1]] = 1'b1;
    read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, a[0]);
    read(3, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, a[1] + 40'd128);
    wait_idle();
    wait_cycles(2000);
    if (watch_meta_reads > META_LOST_READ_LIMIT) begin
      $fatal(1, "MISMATCH %0d reads of the metadata line, at most %0d expected", watch_meta_reads,
             META_LOST_READ_LIMIT);
    end
    for (int i = 0; i < 64; i++) begin
      if (u_mem.backdoor_read(code_line + 40'(i)) !== codes_before[i]) begin
        $fatal(1, "MISMATCH byte %0d of the lost metadata line changed in memory", i);
      end
    end
    watch_meta_line = '1;
    cfg_timeout = 16'd0;
    u_mem.clear_injections();
  endtask
