// =============================================================================
// tb_l2_atomic.sv
// Unit testbench for the L2 atomic unit
// =============================================================================

`include "thb_defs.vh"

module tb_l2_atomic;

  import thb_amo_ref_pkg::*;

  // ===========================================================================
  // Parameters and DUT
  // ===========================================================================

  localparam ENTRIES = 16;
  localparam ENTRY_W = 4;
  localparam TAG_W = 16;
  localparam PLACE_W = 14;
  localparam LINE_W = `THB_ADDR_W - `THB_ADDR_LINE_LSB;
  localparam LINES = 64;
  localparam LINE_WORDS = 16;
  localparam LINE_BASE = 33'h0_1234_5600;
  localparam RANDOM_ACCESSES = 4000;
  localparam COUNTER_ADDS = 64;
  localparam STREAM_ATOMICS = 512;
  localparam WATCHDOG_CYCLES = 400000;

  typedef enum int {
    KIND_LOAD,
    KIND_STORE,
    KIND_ATOMIC
  } kind_t;

  typedef struct {
    kind_t       kind;
    int          line;
    int          word;
    logic [3:0]  op;
    logic        size;
    logic [2:0]  sub;
    logic [63:0] operand;
    logic [63:0] compare;
    logic        error;
    logic        double;
    logic        through;
    logic [7:0]  store_mask;
  } access_t;

  typedef struct {
    int                 due;
    logic [ENTRY_W-1:0] entry;
    logic [63:0]        word;
    logic               double;
  } read_t;

  typedef struct {
    logic         err;
    logic [511:0] data;
    int           line;
  } expect_t;

  logic               clk;
  logic               rst_n;
  logic               access_valid;
  logic               access_ready;
  logic [ LINE_W-1:0] access_line;
  logic               access_atomic;
  logic [        3:0] access_op;
  logic               access_size;
  logic [        5:0] access_offset;
  logic [       63:0] access_operand;
  logic [       63:0] access_compare;
  logic               access_error;
  logic               access_through;
  logic [  TAG_W-1:0] access_tag;
  logic [PLACE_W-1:0] access_place;
  logic [ENTRY_W-1:0] access_entry;
  logic               old_valid;
  logic [ENTRY_W-1:0] old_entry;
  logic [       63:0] old_word;
  logic               old_double;
  logic               result_valid;
  logic [  TAG_W-1:0] result_tag;
  logic [      511:0] result_data;
  logic               result_err;
  logic               write_valid;
  logic               write_ready;
  logic [PLACE_W-1:0] write_place;
  logic [ LINE_W-1:0] write_line;
  logic [      511:0] write_data;
  logic [       63:0] write_mask;
  logic               write_through;
  logic               atomic_busy;

  thb_l2_atomic #(
      .ENTRIES(ENTRIES),
      .ENTRY_W(ENTRY_W),
      .TAG_W  (TAG_W),
      .PLACE_W(PLACE_W)
  ) u_atomic (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_access_valid  (access_valid),
      .s_access_ready  (access_ready),
      .s_access_line   (access_line),
      .s_access_atomic (access_atomic),
      .s_access_op     (access_op),
      .s_access_size   (access_size),
      .s_access_offset (access_offset),
      .s_access_operand(access_operand),
      .s_access_compare(access_compare),
      .s_access_error  (access_error),
      .s_access_through(access_through),
      .s_access_tag    (access_tag),
      .s_access_place  (access_place),
      .m_access_entry  (access_entry),
      .s_old_valid     (old_valid),
      .s_old_entry     (old_entry),
      .s_old_word      (old_word),
      .s_old_double    (old_double),
      .m_result_valid  (result_valid),
      .m_result_tag    (result_tag),
      .m_result_data   (result_data),
      .m_result_err    (result_err),
      .m_write_valid   (write_valid),
      .m_write_ready   (write_ready),
      .m_write_place   (write_place),
      .m_write_line    (write_line),
      .m_write_data    (write_data),
      .m_write_mask    (write_mask),
      .m_write_through (write_through),
      .busy            (atomic_busy)
  );

  // ===========================================================================
  // Testbench state
  // ===========================================================================

  logic    [63:0] array_mem           [LINES] [LINE_WORDS];
  logic    [63:0] ref_mem             [LINES] [LINE_WORDS];

  access_t        access_queue        [    $];
  read_t          read_queue          [    $];
  expect_t        expected            [int];
  logic           through_of_tag      [int];

  int             cycle;
  int             seed;
  int             next_tag;
  int             last_due;
  int             read_min;
  int             read_spread;
  int             write_ready_percent;
  int             gap_percent;
  bit             hold_reset;
  bit             after_reset;
  int             atomics_done;
  int             writes_done;
  int             writes_expected;
  int             results_done;
  int             errors_done;
  int             cas_hits;
  int             cas_misses;
  int             held_cycles;
  int             accepts;
  int             first_accept;
  int             last_accept;
  bit             measure;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic int urand(int limit);
    return $urandom % limit;
  endfunction

  function automatic logic [63:0] rand64();
    return {$urandom, $urandom};
  endfunction

  function automatic logic [LINE_W-1:0] line_address(int line);
    return LINE_BASE + LINE_W'(line * 5);
  endfunction

  function automatic int access_bytes(access_t a);
    return a.size ? 8 : 4;
  endfunction

  // Ordered effect of an accepted access on the reference and the array image
  task automatic accept_access(access_t a);
    amo_result_t        r;
    logic        [63:0] old_value;
    logic        [63:0] operand;
    logic        [63:0] lanes;
    logic        [63:0] merged;
    expect_t            e;
    read_t              rd;
    bit                 upper;

    case (a.kind)
      KIND_LOAD: begin
        for (int w = 0; w < LINE_WORDS; w++) begin
          if (array_mem[a.line][w] !== ref_mem[a.line][w])
            $fatal(
                1,
                "load of line %0d word %0d passed an atomic: array %h, reference %h",
                a.line,
                w,
                array_mem[a.line][w],
                ref_mem[a.line][w]
            );
        end
      end
      KIND_STORE: begin
        for (int b = 0; b < 8; b++) begin
          if (a.store_mask[b]) begin
            array_mem[a.line][a.word][8*b+:8] = a.operand[8*b+:8];
            ref_mem[a.line][a.word][8*b+:8]   = a.operand[8*b+:8];
          end
        end
      end
      KIND_ATOMIC: begin
        upper = !a.size && a.sub[2];
        old_value = upper ? (ref_mem[a.line][a.word] >> 32) : ref_mem[a.line][a.word];
        operand = upper ? (a.operand >> 32) : a.operand;
        r = amo_apply(int'(a.op), access_bytes(a), old_value, operand, a.compare);
        if (a.error || a.double) begin
          r.err   = 1;
          r.write = 0;
        end
        if (a.op == 4'd9 && !r.err) begin
          if (r.write) cas_hits++;
          else cas_misses++;
        end
        if (r.write) begin
          lanes = upper ? 64'hFFFF_FFFF_0000_0000 : (a.size ? '1 : 64'h0000_0000_FFFF_FFFF);
          merged = upper ? (r.new_value << 32) : r.new_value;
          ref_mem[a.line][a.word] = (ref_mem[a.line][a.word] & ~lanes) | (merged & lanes);
          writes_expected++;
        end
        e.err  = r.err;
        e.line = a.line;
        e.data = '0;
        if (!r.err) begin
          e.data[64*a.word[2:0]+:64] = upper ? (r.old_value << 32) : r.old_value;
        end
        expected[next_tag] = e;
        through_of_tag[next_tag] = a.through;

        // Read of the array, returned in order after a random latency
        rd.entry = access_entry;
        rd.word = array_mem[a.line][a.word];
        rd.double = a.double;
        rd.due = cycle + read_min + urand(read_spread + 1);
        if (rd.due <= last_due) rd.due = last_due + 1;
        last_due = rd.due;
        read_queue.push_back(rd);
        next_tag = (next_tag + 1) % (1 << TAG_W);
      end
      default: ;
    endcase
  endtask

  task automatic drive_head();
    access_t a;
    if (access_queue.size() == 0 || urand(100) < gap_percent) begin
      access_valid <= 1'b0;
      return;
    end
    a = access_queue[0];
    access_valid <= 1'b1;
    access_line <= line_address(a.line);
    access_atomic <= (a.kind == KIND_ATOMIC);
    access_op <= a.op;
    access_size <= a.size;
    access_offset <= {a.word[2:0], a.sub};
    access_operand <= a.operand;
    access_compare <= a.compare;
    access_error <= a.error;
    access_through <= a.through;
    access_tag <= TAG_W'(next_tag);
    access_place <= PLACE_W'({a.line, a.word[3]});
  endtask

  // ===========================================================================
  // Clocked model of the slice around the unit
  // ===========================================================================

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: run passed %0d cycles", WATCHDOG_CYCLES);

    if (!rst_n || hold_reset) begin
      access_valid <= 1'b0;
      old_valid <= 1'b0;
      write_ready <= 1'b0;
    end else begin
      // First cycle after reset
      if (after_reset) begin
        if (result_valid || write_valid || atomic_busy)
          $fatal(1, "state left over from before the reset");
        if (!access_ready) $fatal(1, "access not ready in the first cycle after reset");
        after_reset = 0;
      end

      // Result beats
      if (result_valid) begin
        if (!expected.exists(int'(result_tag))) $fatal(1, "result for unknown tag %0d", result_tag);
        if (result_err !== expected[int'(result_tag)].err)
          $fatal(
              1,
              "tag %0d err %0d, expected %0d",
              result_tag,
              result_err,
              expected[int'(result_tag)].err
          );
        if (!result_err && result_data !== expected[int'(result_tag)].data)
          $fatal(
              1,
              "tag %0d data %h, expected %h",
              result_tag,
              result_data,
              expected[int'(result_tag)].data
          );
        expected.delete(int'(result_tag));
        results_done++;
        if (result_err) errors_done++;
      end

      // Array writes
      if (write_valid && write_ready) begin
        int line;
        int half;
        line = int'(write_place[PLACE_W-1:1]);
        half = int'(write_place[0]);
        if (write_line !== line_address(line))
          $fatal(1, "write line %h for place of line %0d", write_line, line);
        for (int b = 0; b < 64; b++) begin
          if (write_mask[b]) array_mem[line][8*half+b/8][8*(b%8)+:8] = write_data[8*b+:8];
        end
        writes_done++;
      end

      // Accepted access
      if (access_valid && access_ready) begin
        if (access_queue[0].kind == KIND_ATOMIC) atomics_done++;
        accept_access(access_queue[0]);
        void'(access_queue.pop_front());
        accepts++;
        if (measure) begin
          if (first_accept < 0) first_accept = cycle;
          last_accept = cycle;
        end
      end else if (access_valid) begin
        held_cycles++;
      end

      // Old words from the array model
      if (read_queue.size() > 0 && read_queue[0].due <= cycle) begin
        old_valid  <= 1'b1;
        old_entry  <= read_queue[0].entry;
        old_word   <= read_queue[0].word;
        old_double <= read_queue[0].double;
        void'(read_queue.pop_front());
      end else begin
        old_valid <= 1'b0;
        old_entry <= 'x;
        old_word  <= 'x;
      end

      write_ready <= (urand(100) < write_ready_percent);
      if (access_valid && !access_ready) begin
        // Held requests keep their payload
      end else begin
        drive_head();
      end
    end
  end

  // ===========================================================================
  // Request builders
  // ===========================================================================

  function automatic access_t make_atomic(int line, int word, int op, bit size, int sub,
                                          logic [63:0] operand, logic [63:0] compare);
    access_t a;
    a.kind = KIND_ATOMIC;
    a.line = line;
    a.word = word;
    a.op = 4'(op);
    a.size = size;
    a.sub = size ? 3'd0 : 3'(sub & 4);
    a.operand = operand;
    a.compare = compare;
    a.error = 0;
    a.double = 0;
    a.through = 0;
    a.store_mask = 0;
    return a;
  endfunction

  function automatic access_t make_store(int line, int word, logic [63:0] data, logic [7:0] mask);
    access_t a;
    a = make_atomic(line, word, 0, 1, 0, data, 0);
    a.kind = KIND_STORE;
    a.store_mask = mask;
    return a;
  endfunction

  function automatic access_t make_load(int line);
    access_t a;
    a = make_atomic(line, 0, 0, 1, 0, 0, 0);
    a.kind = KIND_LOAD;
    return a;
  endfunction

  function automatic access_t random_access(int lines);
    access_t a;
    int      pick;
    int      line;
    int      word;
    int      op;
    pick = urand(100);
    line = urand(lines);
    word = urand(LINE_WORDS);
    if (pick < 25) return make_load(line);
    if (pick < 45) return make_store(line, word, rand64(), 8'($urandom));
    op = (urand(100) < 6) ? 10 + urand(6) : urand(10);
    a  = make_atomic(line, word, op, urand(2) == 1, urand(8), rand64(), rand64());
    // Compare values that hit: the current reference word is not known here,
    // so a small value range makes hits common for CAS
    if (op == 9 && urand(2) == 1) begin
      a.operand = 64'(urand(4));
      a.compare = 64'(urand(4));
    end
    a.error   = (urand(100) < 4);
    a.double  = (urand(100) < 4);
    a.through = (urand(2) == 1);
    return a;
  endfunction

  // ===========================================================================
  // Phases
  // ===========================================================================

  task automatic wait_drain();
    int guard;
    guard = 0;
    while (access_queue.size() != 0 || read_queue.size() != 0 || expected.size() != 0 ||
           atomic_busy) begin
      @(posedge clk);
      guard++;
      if (guard > 100000) $fatal(1, "drain did not finish");
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic check_image(string phase);
    for (int l = 0; l < LINES; l++) begin
      for (int w = 0; w < LINE_WORDS; w++) begin
        if (array_mem[l][w] !== ref_mem[l][w])
          $fatal(
              1,
              "%s: line %0d word %0d array %h, reference %h",
              phase,
              l,
              w,
              array_mem[l][w],
              ref_mem[l][w]
          );
      end
    end
  endtask

  task automatic apply_reset(int cycles);
    hold_reset = 1;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    access_queue.delete();
    read_queue.delete();
    atomics_done -= expected.size();
    expected.delete();
    last_due = 0;
    // Writes cut off by the reset are lost, as the array's queue is reset too
    ref_mem = array_mem;
    rst_n = 1'b1;
    hold_reset = 0;
    after_reset = 1;
  endtask

  // Every opcode and size against signed and unsigned edge values
  task automatic phase_edges();
    logic [63:0] values[12];
    int          line;
    int          word;
    int          count;
    values = '{
        64'h0,
        64'h1,
        64'h2,
        64'h7FFF_FFFF,
        64'h8000_0000,
        64'hFFFF_FFFF,
        64'h1_0000_0000,
        64'h7FFF_FFFF_FFFF_FFFF,
        64'h8000_0000_0000_0000,
        64'hFFFF_FFFF_FFFF_FFFF,
        64'hFFFF_FFFF_8000_0000,
        64'h8000_0000_7FFF_FFFF
    };
    count = 0;
    for (int op = 0; op < 16; op++) begin
      for (int size = 0; size < 2; size++) begin
        for (int i = 0; i < 12; i++) begin
          for (int j = 0; j < 12; j++) begin
            access_t        a;
            logic    [63:0] old_value;
            logic    [63:0] operand;
            logic    [63:0] compare;
            int             sub;
            line = count % LINES;
            word = (count / LINES) % LINE_WORDS;
            sub = (count % 2) * 4;
            old_value = values[i];
            operand = values[j];
            // CAS alternates between a compare that hits and one that misses
            compare = (j % 2 == 0) ? values[i] : values[i] ^ 64'h1_0000_0001;
            if (size == 0) begin
              // Garbage in the unused half of the compare value must be ignored
              compare[63:32] = $urandom;
              if (sub == 4) begin
                access_queue.push_back(make_store(line, word, old_value << 32, 8'hF0));
                operand = (operand << 32) | 64'($urandom);
              end else begin
                access_queue.push_back(make_store(line, word, old_value, 8'h0F));
                operand = {32'($urandom), operand[31:0]};
              end
            end else begin
              access_queue.push_back(make_store(line, word, old_value, 8'hFF));
            end
            a = make_atomic(line, word, op, size[0], sub, operand, compare);
            access_queue.push_back(a);
            count++;
          end
        end
        wait_drain();
      end
    end
    check_image("edges");
    $display("edges: %0d atomics, %0d CAS hits, %0d CAS misses", count, cas_hits, cas_misses);
    if (cas_hits == 0 || cas_misses == 0) $fatal(1, "CAS hit and miss not both seen");
  endtask

  // Back-to-back atomics to one word, checked against a literal count
  task automatic phase_counter();
    logic [31:0] wrapped;
    int          start;
    int          saved_ready;
    int          saved_gap;
    int          saved_min;
    int          saved_spread;

    // Unloaded array: old word four cycles after the read, no write back-pressure
    saved_ready = write_ready_percent;
    saved_gap = gap_percent;
    saved_min = read_min;
    saved_spread = read_spread;
    write_ready_percent = 100;
    gap_percent = 0;
    read_min = 3;
    read_spread = 0;
    for (int i = 0; i < COUNTER_ADDS; i++) begin
      access_queue.push_back(make_atomic(5, 7, 0, 1, 0, 64'h3, 64'h0));
    end
    start = cycle;
    wait_drain();
    $display("counter: %0d adds to one word in %0d cycles, %0.1f cycles each", COUNTER_ADDS,
             cycle - start - 4, real'(cycle - start - 4) / real'(COUNTER_ADDS));
    write_ready_percent = saved_ready;
    gap_percent = saved_gap;
    read_min = saved_min;
    read_spread = saved_spread;

    access_queue.push_back(make_store(1, 3, 64'h0, 8'hFF));
    access_queue.push_back(make_store(2, 9, 64'h0000_0000_FFFF_FFF0, 8'hFF));
    for (int i = 0; i < COUNTER_ADDS; i++) begin
      access_queue.push_back(make_atomic(1, 3, 0, 1, 0, 64'h1, 64'h0));
      access_queue.push_back(make_atomic(2, 9, 0, 0, 0, {32'($urandom), 32'h1}, 64'h0));
    end
    wait_drain();
    check_image("counter");
    if (array_mem[1][3] !== 64'(COUNTER_ADDS))
      $fatal(1, "64-bit counter ends at %0d, expected %0d", array_mem[1][3], COUNTER_ADDS);
    wrapped = 32'hFFFF_FFF0 + COUNTER_ADDS;
    if (array_mem[2][9] !== {32'h0, wrapped})
      $fatal(1, "32-bit counter ends at %h", array_mem[2][9]);
    $display("counter: %0d adds to each of two words, %0d held cycles", COUNTER_ADDS, held_cycles);
  endtask

  // Atomics to distinct lines at one a cycle
  task automatic phase_stream();
    int  saved_ready;
    int  saved_gap;
    int  saved_min;
    int  saved_spread;
    real rate;
    saved_ready = write_ready_percent;
    saved_gap = gap_percent;
    saved_min = read_min;
    saved_spread = read_spread;
    write_ready_percent = 100;
    gap_percent = 0;
    read_min = 4;
    read_spread = 0;
    for (int i = 0; i < STREAM_ATOMICS; i++) begin
      access_queue.push_back(
          make_atomic(
          i % LINES, (i / LINES) % LINE_WORDS, i % 10, (i % 2) == 1, i % 8, rand64(), rand64()));
    end
    first_accept = -1;
    measure = 1;
    wait_drain();
    measure = 0;
    rate = real'(STREAM_ATOMICS) / real'(last_accept - first_accept + 1);
    $display("stream: %0d atomics in %0d cycles, %.3f a cycle", STREAM_ATOMICS,
             last_accept - first_accept + 1, rate);
    if (rate < 0.99) $fatal(1, "atomic rate %.3f a cycle, below one a cycle", rate);
    check_image("stream");
    write_ready_percent = saved_ready;
    gap_percent = saved_gap;
    read_min = saved_min;
    read_spread = saved_spread;
  endtask

  // Mixed traffic on a few lines with a reset in the middle
  task automatic phase_random();
    int reset_at;
    reset_at = RANDOM_ACCESSES / 3 + urand(RANDOM_ACCESSES / 3);
    for (int i = 0; i < RANDOM_ACCESSES; i++) begin
      access_queue.push_back(random_access((urand(10) == 0) ? LINES : 4));
      if (i == reset_at) begin
        while (access_queue.size() > 20) @(posedge clk);
        repeat (urand(4)) @(posedge clk);
        if (!atomic_busy) $display("random: unit idle at reset");
        apply_reset(1 + urand(3));
        $display("random: reset after %0d accesses", i);
      end
      if (access_queue.size() > 40) @(posedge clk);
    end
    wait_drain();
    check_image("random");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    hold_reset = 0;
    after_reset = 0;
    access_valid = 1'b0;
    old_valid = 1'b0;
    write_ready = 1'b0;
    cycle = 0;
    next_tag = 0;
    last_due = 0;
    read_min = 3;
    read_spread = 5;
    write_ready_percent = 70;
    gap_percent = 20;
    measure = 0;
    for (int l = 0; l < LINES; l++) begin
      for (int w = 0; w < LINE_WORDS; w++) begin
        array_mem[l][w] = rand64();
        ref_mem[l][w]   = array_mem[l][w];
      end
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    after_reset = 1;

    phase_edges();
    phase_counter();
    phase_stream();
    phase_random();

    $display("%0d atomics, %0d results (%0d errors), %0d writes (%0d expected)", atomics_done,
             results_done, errors_done, writes_done, writes_expected);
    if (results_done != atomics_done) $fatal(1, "results do not match atomics");
    $display("TEST PASSED");
    $finish;
  end

endmodule
