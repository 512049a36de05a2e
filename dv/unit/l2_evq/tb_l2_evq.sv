// =============================================================================
// tb_l2_evq.sv
// Unit testbench for the slice error event queue
// =============================================================================

`include "thb_defs.vh"

module tb_l2_evq;

  // ===========================================================================
  // Parameters and DUT
  // ===========================================================================

  localparam TRANSITS = 3;
  localparam SOURCES = 8 + TRANSITS;
  localparam EVT_W = `THB_EVT_W;
  localparam WATCHDOG_CYCLES = 200000;
  localparam FIFO_DEPTH = 8;

  logic                      clk;
  logic                      rst_n;
  logic [       SOURCES-1:0] in_valid;
  logic [         EVT_W-1:0] in_data      [SOURCES];
  logic [TRANSITS*EVT_W-1:0] transit_data;
  logic                      m_evt_valid;
  logic [         EVT_W-1:0] m_evt_data;
  logic                      overrun;

  thb_l2_evq #(
      .TRANSITS(TRANSITS)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_tag_evt_valid    (in_valid[0]),
      .s_tag_evt_data     (in_data[0]),
      .s_data_evt_valid   (in_valid[1]),
      .s_data_evt_data    (in_data[1]),
      .s_meta_evt_valid   (in_valid[2]),
      .s_meta_evt_data    (in_data[2]),
      .s_mif_evt_valid    (in_valid[3]),
      .s_mif_evt_data     (in_data[3]),
      .s_scrub_evt_valid  (in_valid[4]),
      .s_scrub_evt_data   (in_data[4]),
      .s_quar_evt_valid   (in_valid[5]),
      .s_quar_evt_data    (in_data[5]),
      .s_qhit_evt_valid   (in_valid[6]),
      .s_qhit_evt_data    (in_data[6]),
      .s_decomp_evt_valid (in_valid[7]),
      .s_decomp_evt_data  (in_data[7]),
      .s_transit_evt_valid(in_valid[SOURCES-1:8]),
      .s_transit_evt_data (transit_data),
      .m_evt_valid        (m_evt_valid),
      .m_evt_data         (m_evt_data),
      .overrun            (overrun)
  );

  always_comb begin
    for (int t = 0; t < TRANSITS; t++) transit_data[t*EVT_W+:EVT_W] = in_data[8+t];
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Reference
  // ===========================================================================

  // Every event sent is kept by port and severity. A record received must be
  // one of the records sent on its lane, and the counts must match once the
  // queue drains. An event that found its source FIFO full repeats the record
  // of its overflow lane, so a record seen again is counted as a repeat.
  logic [EVT_W-1:0] sent_q[SOURCES*2][$];
  bit ever_sent[SOURCES*2][logic [EVT_W-1:0]];
  int sent_count[SOURCES*2];
  int received_count[SOURCES*2];
  int repeats = 0;
  int errors = 0;
  int cycles = 0;

  function automatic int port_of(logic [EVT_W-1:0] data);
    return int'(data[`THB_EVT_SYN_LSB+:4]);
  endfunction

  function automatic logic [EVT_W-1:0] make_event(int port, bit uncorrected);
    logic [EVT_W-1:0] data;
    data = '0;
    data[`THB_EVT_SEV] = uncorrected;
    data[`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB] = 4'($urandom_range(0, 12));
    data[`THB_EVT_ADDR_MSB:`THB_EVT_ADDR_LSB] = {$urandom(), 8'($urandom())};
    // The port number rides in the syndrome so the checker can find the lane
    data[`THB_EVT_SYN_LSB+:4] = 4'(port);
    data[`THB_EVT_SYN_LSB+4+:4] = 4'($urandom());
    return data;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      cycles++;
      for (int p = 0; p < SOURCES; p++) begin
        if (in_valid[p]) begin
          sent_q[p*2+in_data[p][`THB_EVT_SEV]].push_back(in_data[p]);
          ever_sent[p*2+in_data[p][`THB_EVT_SEV]][in_data[p]] = 1'b1;
          sent_count[p*2+in_data[p][`THB_EVT_SEV]]++;
        end
      end
      if (m_evt_valid) begin
        int lane;
        int found;
        lane = port_of(m_evt_data) * 2 + m_evt_data[`THB_EVT_SEV];
        received_count[lane]++;
        found = -1;
        foreach (sent_q[lane][i]) begin
          if (found < 0 && sent_q[lane][i] == m_evt_data) found = i;
        end
        if (found >= 0) begin
          sent_q[lane].delete(found);
        end else if (ever_sent[lane].exists(m_evt_data)) begin
          repeats++;
        end else begin
          errors++;
          $error("MISMATCH record %h was never sent on lane %0d", m_evt_data, lane);
        end
      end
    end
  end

  // ===========================================================================
  // Tasks
  // ===========================================================================

  task automatic idle_inputs();
    in_valid = '0;
    for (int p = 0; p < SOURCES; p++) in_data[p] = 'x;
  endtask

  task automatic drain();
    int quiet;
    int waited;
    idle_inputs();
    // Eleven busy sources can leave a backlog of more than 40 records
    quiet = 0;
    waited = 0;
    while ((quiet < 40) && (waited < 20000)) begin
      @(posedge clk);
      quiet = m_evt_valid ? 0 : quiet + 1;
      waited++;
    end
    for (int lane = 0; lane < SOURCES * 2; lane++) begin
      if (sent_count[lane] != received_count[lane]) begin
        errors++;
        $error("MISMATCH lane %0d sent %0d received %0d", lane, sent_count[lane],
               received_count[lane]);
      end
    end
  endtask

  // Every record of a sparse stream leaves unchanged and in order
  task automatic case_sparse();
    logic [EVT_W-1:0] expect_q[$];
    int got;
    $display("case: one event at a time");
    got = 0;
    fork
      begin
        for (int n = 0; n < 200; n++) begin
          int p;
          p = $urandom_range(0, SOURCES - 1);
          @(negedge clk);
          idle_inputs();
          in_valid[p] = 1'b1;
          in_data[p]  = make_event(p, 1'($urandom()));
          expect_q.push_back(in_data[p]);
          @(negedge clk);
          idle_inputs();
          repeat ($urandom_range(0, 2)) @(negedge clk);
        end
      end
      begin
        while (got < 200) begin
          @(posedge clk);
          if (m_evt_valid) begin
            if (expect_q.size() == 0 || expect_q[0] != m_evt_data) begin
              errors++;
              $error("MISMATCH sparse record %h", m_evt_data);
            end else begin
              void'(expect_q.pop_front());
            end
            got++;
          end
        end
      end
    join
    drain();
  endtask

  // Every source at once, each on its own lane, keep every record
  task automatic case_burst();
    logic [EVT_W-1:0] expect_q[$];
    $display("case: all sources in one cycle");
    for (int round = 0; round < 50; round++) begin
      @(negedge clk);
      for (int p = 0; p < SOURCES; p++) begin
        in_valid[p] = 1'b1;
        in_data[p]  = make_event(p, 1'($urandom()));
        expect_q.push_back(in_data[p]);
      end
      @(negedge clk);
      idle_inputs();
      repeat (SOURCES + 2) begin
        @(posedge clk);
        if (m_evt_valid) begin
          int found;
          found = -1;
          foreach (expect_q[i]) if (found < 0 && expect_q[i] == m_evt_data) found = i;
          if (found < 0) begin
            errors++;
            $error("MISMATCH burst record %h", m_evt_data);
          end else begin
            expect_q.delete(found);
          end
        end
      end
      if (expect_q.size() != 0) begin
        errors++;
        $error("MISMATCH %0d burst records missing", expect_q.size());
        expect_q.delete();
      end
    end
    drain();
  endtask

  // Every source for as many cycles as its FIFO holds: every record leaves
  // with its own address, in order per source, and none repeats
  task automatic case_deep_burst();
    logic [EVT_W-1:0] expect_q[SOURCES][$];
    int got;
    int start_repeats;
    $display("case: all sources for %0d cycles", FIFO_DEPTH);
    start_repeats = repeats;
    for (int round = 0; round < 20; round++) begin
      got = 0;
      fork
        begin
          for (int n = 0; n < FIFO_DEPTH; n++) begin
            @(negedge clk);
            for (int p = 0; p < SOURCES; p++) begin
              in_valid[p] = 1'b1;
              in_data[p]  = make_event(p, 1'($urandom()));
              expect_q[p].push_back(in_data[p]);
            end
          end
          @(negedge clk);
          idle_inputs();
        end
        begin
          while (got < SOURCES * FIFO_DEPTH) begin
            int p;
            @(posedge clk);
            if (m_evt_valid) begin
              p = port_of(m_evt_data);
              if (expect_q[p].size() == 0 || expect_q[p][0] != m_evt_data) begin
                errors++;
                $error("MISMATCH deep burst record %h", m_evt_data);
              end else begin
                void'(expect_q[p].pop_front());
              end
              got++;
            end
          end
        end
      join
    end
    if (repeats != start_repeats) begin
      errors++;
      $error("MISMATCH %0d repeated records in a burst that fits", repeats - start_repeats);
    end
    drain();
  endtask

  // Random load above the drain rate, counts must still balance
  task automatic case_overload(int cycles_long, int percent);
    $display("case: random load, %0d percent per source", percent);
    for (int n = 0; n < cycles_long; n++) begin
      @(negedge clk);
      for (int p = 0; p < SOURCES; p++) begin
        in_valid[p] = ($urandom_range(0, 99) < percent);
        in_data[p]  = make_event(p, 1'($urandom()));
      end
    end
    idle_inputs();
    repeat (3000) @(posedge clk);
    drain();
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("seed %0d", seed);
    idle_inputs();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    case_sparse();
    case_burst();
    case_deep_burst();
    case_overload(2000, 15);
    case_overload(1000, 40);

    // Reset in the middle of a load, then traffic again
    fork
      case_overload(300, 50);
      begin
        repeat (150) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b0;
        @(negedge clk);
        @(negedge clk);
        rst_n = 1'b1;
      end
    join_any
    disable fork;
    idle_inputs();
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    for (int lane = 0; lane < SOURCES * 2; lane++) begin
      sent_q[lane].delete();
      ever_sent[lane].delete();
      sent_count[lane] = 0;
      received_count[lane] = 0;
    end
    rst_n = 1'b1;
    case_sparse();
    case_overload(500, 10);

    if (cycles == 0) $fatal(1, "FAIL no cycles ran");
    if (errors != 0) $fatal(1, "FAIL %0d errors", errors);
    $display("%0d cycles, %0d repeated records", cycles, repeats);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "FAIL watchdog");
  end

endmodule
