// =============================================================================
// tb_l2_data.sv
// Unit testbench for the L2 data array
// =============================================================================

`include "thb_defs.vh"

// Word RAM of one bank, reached through hierarchy for preload and bit flips
`define L2D_MEM(b, w) dut.gen_bank[b].u_bank.gen_word[w].u_ram.mem_reg

module tb_l2_data;

  // ===========================================================================
  // Parameters and DUT
  // ===========================================================================

  localparam DEST_W = 16;
  localparam BANKS = 4;
  localparam ROWS = 4096;
  localparam WORDS = 8;
  localparam BEAT_BYTES = 64;
  localparam RANDOM_CMDS = 40000;
  localparam BURST_CMDS = 1500;
  localparam STREAM_BEATS = 2000;
  localparam ERROR_ROUNDS = 600;
  localparam RESET_ROUNDS = 8;
  localparam POISON_ROUNDS = 32;
  localparam WATCHDOG_CYCLES = 1000000;
  localparam READ_TIMEOUT = 2000;
  localparam UNLOADED_LATENCY = 4;
  localparam RECENT_WRITE_CYCLES = 64;

  logic                     clk;
  logic                     rst_n;
  logic                     s_cmd_valid;
  logic                     s_cmd_ready;
  logic                     s_cmd_write;
  logic [`THB_L2_SET_W-1:0] s_cmd_set;
  logic [`THB_L2_WAY_W-1:0] s_cmd_way;
  logic                     s_cmd_half;
  logic [  `THB_MASK_W-1:0] s_cmd_mask;
  logic [  `THB_BEAT_W-1:0] s_cmd_data;
  logic                     s_cmd_pair;
  logic [       DEST_W-1:0] s_cmd_dest;
  logic                     s_cmd_block;
  logic [`THB_POISON_W-1:0] s_cmd_poison;
  logic                     s_side_write;
  logic [              1:0] s_side_bank;
  logic [  `THB_BEAT_W-1:0] s_side_data;
  logic                     side_room;
  logic                     m_rd_valid;
  logic [  `THB_BEAT_W-1:0] m_rd_data;
  logic [       DEST_W-1:0] m_rd_dest;
  logic                     m_rd_half;
  logic [`THB_POISON_W-1:0] m_rd_word_single;
  logic [`THB_POISON_W-1:0] m_rd_word_double;
  logic                     m_mrg_valid;
  logic [  `THB_MASK_W-1:0] m_mrg_mask;
  logic                     busy;

  thb_l2_data #(
      .DEST_W(DEST_W)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_cmd_valid     (s_cmd_valid),
      .s_cmd_ready     (s_cmd_ready),
      .s_cmd_write     (s_cmd_write),
      .s_cmd_set       (s_cmd_set),
      .s_cmd_way       (s_cmd_way),
      .s_cmd_half      (s_cmd_half),
      .s_cmd_mask      (s_cmd_mask),
      .s_cmd_data      (s_cmd_data),
      .s_cmd_pair      (s_cmd_pair),
      .s_cmd_dest      (s_cmd_dest),
      .s_cmd_block     (s_cmd_block),
      .s_cmd_poison    (s_cmd_poison),
      .s_side_write    (s_side_write),
      .s_side_bank     (s_side_bank),
      .s_side_data     (s_side_data),
      .side_room       (side_room),
      .m_rd_valid      (m_rd_valid),
      .m_rd_data       (m_rd_data),
      .m_rd_dest       (m_rd_dest),
      .m_rd_half       (m_rd_half),
      .m_rd_word_single(m_rd_word_single),
      .m_rd_word_double(m_rd_word_double),
      .m_mrg_valid     (m_mrg_valid),
      .m_mrg_mask      (m_mrg_mask),
      .busy            (busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;


  // ===========================================================================
  // Reference memory
  // ===========================================================================

  // Data of every 64-bit word, whether it is known, and whether it must read
  // as uncorrectable
  logic [63:0] ref_data  [BANKS][ROWS][WORDS];
  bit          ref_known [BANKS][ROWS][WORDS];
  bit          ref_poison[BANKS][ROWS][WORDS];

  // single_rule for reads is 0 (flag clear), 1 (flag set) or 2 (either)
  typedef struct {
    bit         write;
    bit [8:0]   set;
    bit [3:0]   way;
    bit         half;
    bit [63:0]  mask;
    bit [511:0] data;
    bit         pair;
    bit         block;
    bit [7:0]   poison;
    bit [2047:0] block_data;
    int         single_rule;
    int         gap_before;
  } cmd_t;

  typedef struct {
    int         bank;
    int         row;
    bit         half;
    bit [511:0] data;
    bit [7:0]   known;
    bit [7:0]   poison;
    int         single_rule;
    int         pair_role;
    int         partner;
    longint     accept_cycle;
  } expect_t;

  typedef struct {
    int       bank;
    int       row;
    bit [7:0] words;
    longint   cycle;
  } recent_t;

  cmd_t    cmd_queue            [$];
  expect_t expected             [int];
  recent_t recent_writes        [$];

  longint  cycle;
  int      dest_count;
  bit      abort_traffic;
  bit      driving;
  int      open_pair;
  int      pending_second;
  longint  pending_second_cycle;
  longint  last_accept_cycle;
  longint  beats_seen;
  longint  first_beat_cycle;
  longint  last_beat_cycle;
  int      latency_min;
  int      latency_max;
  int      last_latency;
  int      errors_injected;

  function automatic int bank_of(bit [3:0] way, bit half);
    return int'({way[0], half});
  endfunction

  function automatic int row_of(bit [8:0] set, bit [3:0] way);
    return int'({set, way[3:1]});
  endfunction

  // ===========================================================================
  // Backdoor
  // ===========================================================================

  `include "thb_l2_data_backdoor.svh"

  function automatic void flip(int bank, int row, int word, int bit_index);
    logic [71:0] value;
    value = peek(bank, word, row);
    value[bit_index] = ~value[bit_index];
    poke(bank, word, row, value);
    errors_injected++;
  endfunction

  function automatic void expect_stored(int bank, int row, int word, logic [71:0] value,
                                        string what);
    logic [71:0] stored;
    stored = peek(bank, word, row);
    if (stored !== value) begin
      $fatal(1, "%s: bank %0d row %0d word %0d holds %h, expected %h", what, bank, row, word,
             stored, value);
    end
  endfunction

  // ===========================================================================
  // Reference model update at acceptance
  // ===========================================================================

  function automatic void model_accept(cmd_t command, int dest);
    int bank;
    int row;
    bank = bank_of(command.way, command.half);
    row = row_of(command.set, command.way);
    last_accept_cycle = cycle;
    if (command.block) begin
      if (open_pair >= 0) $fatal(1, "block write accepted as the second half of a pair");
      for (int b = 0; b < BANKS; b++) begin
        recent_t entry;
        entry.bank  = b;
        entry.row   = row;
        entry.words = '1;
        entry.cycle = cycle;
        for (int w = 0; w < WORDS; w++) begin
          ref_data[b][row][w]   = command.block_data[b*512+w*64+:64];
          ref_known[b][row][w]  = 1'b1;
          ref_poison[b][row][w] = 1'b0;
        end
        recent_writes.push_back(entry);
      end
    end else if (command.write) begin
      recent_t entry;
      if (open_pair >= 0) $fatal(1, "write accepted as the second half of a pair");
      entry.bank  = bank;
      entry.row   = row;
      entry.words = '0;
      entry.cycle = cycle;
      for (int w = 0; w < WORDS; w++) begin
        bit [7:0] byte_mask;
        byte_mask = command.mask[w*8+:8];
        if (byte_mask == 8'h00) continue;
        entry.words[w] = 1'b1;
        if (byte_mask == 8'hff) begin
          ref_data[bank][row][w]   = command.data[w*64+:64];
          ref_known[bank][row][w]  = 1'b1;
          ref_poison[bank][row][w] = 1'b0;
        end else begin
          for (int b = 0; b < 8; b++) begin
            if (byte_mask[b]) ref_data[bank][row][w][b*8+:8] = command.data[w*64+b*8+:8];
          end
        end
        if (command.poison[w]) ref_poison[bank][row][w] = 1'b1;
      end
      recent_writes.push_back(entry);
      while ((recent_writes.size() > 0) &&
             (recent_writes[0].cycle + RECENT_WRITE_CYCLES < cycle)) begin
        void'(recent_writes.pop_front());
      end
    end else begin
      expect_t item;
      item.bank = bank;
      item.row  = row;
      item.half = command.half;
      for (int w = 0; w < WORDS; w++) begin
        item.data[w*64+:64] = ref_data[bank][row][w];
        item.known[w] = ref_known[bank][row][w];
        item.poison[w] = ref_poison[bank][row][w];
      end
      item.single_rule = command.single_rule;
      item.pair_role = 0;
      item.partner = -1;
      item.accept_cycle = cycle;
      if (expected.exists(dest)) $fatal(1, "dest %0d reused while outstanding", dest);
      if (open_pair >= 0) begin
        item.pair_role = 2;
        item.partner = open_pair;
        expected[open_pair].pair_role = 1;
        expected[open_pair].partner = dest;
        open_pair = -1;
      end else if (command.pair) begin
        open_pair = dest;
      end
      expected[dest] = item;
    end
  endfunction

  // ===========================================================================
  // Driver
  // ===========================================================================

  task automatic idle_port();
    s_cmd_valid  <= 1'b0;
    s_cmd_write  <= 1'b0;
    s_cmd_pair   <= 1'b0;
    s_cmd_block  <= 1'b0;
    s_side_write <= 1'b0;
  endtask

  // The only process that drives the command port
  initial begin : driver
    cmd_t command;
    int   dest;
    idle_port();
    forever begin
      if (abort_traffic || (cmd_queue.size() == 0)) begin
        @(posedge clk);
        continue;
      end
      command = cmd_queue.pop_front();
      driving = 1'b1;
      repeat (command.gap_before) @(posedge clk);

      // The halves of a block write go to the side queues first, from a
      // random first bank
      if (command.block) begin
        int first;
        first = $urandom_range(3, 0);
        s_cmd_valid <= 1'b0;
        for (int i = 0; i < BANKS; i++) begin
          int bank;
          bank = (first + i) % BANKS;
          s_side_write <= 1'b1;
          s_side_bank  <= 2'(bank);
          s_side_data  <= command.block_data[bank*512+:512];
          forever begin
            @(posedge clk);
            if ((s_side_write && side_room) || abort_traffic) break;
          end
          if (abort_traffic) break;
        end
        s_side_write <= 1'b0;

        // A reset empties the side queues, so a block cut off by it is dropped
        if (abort_traffic) begin
          idle_port();
          driving = 1'b0;
          continue;
        end
      end
      dest = dest_count;
      dest_count = (dest_count + 1) % (1 << DEST_W);
      s_cmd_valid <= 1'b1;
      s_cmd_write <= command.write;
      s_cmd_set   <= command.set;
      s_cmd_way   <= command.way;
      s_cmd_half  <= command.half;
      s_cmd_mask  <= command.mask;
      s_cmd_data  <= command.data;
      s_cmd_pair  <= command.pair;
      s_cmd_block <= command.block;
      s_cmd_poison <= command.poison;
      s_cmd_dest  <= DEST_W'(dest);
      forever begin
        @(posedge clk);
        if (s_cmd_valid && s_cmd_ready) begin
          model_accept(command, dest);
          break;
        end
        if (abort_traffic) break;
      end
      if ((cmd_queue.size() == 0) || (cmd_queue[0].gap_before != 0) || abort_traffic) begin
        idle_port();
      end
      driving = 1'b0;
    end
  end

  function automatic bit [511:0] random_beat();
    bit [511:0] value;
    for (int i = 0; i < 16; i++) value[i*32+:32] = $urandom();
    return value;
  endfunction

  // Full words, whole-word subsets or random bytes
  function automatic bit [63:0] random_mask();
    bit [63:0] mask;
    int kind;
    kind = $urandom_range(9, 0);
    if (kind < 3) begin
      mask = '1;
    end else if (kind < 6) begin
      for (int w = 0; w < WORDS; w++) begin
        mask[w*8+:8] = ($urandom_range(1, 0) != 0) ? 8'hff : 8'h00;
      end
    end else if (kind < 9) begin
      mask = {$urandom(), $urandom()};
    end else begin
      mask = '0;
      mask[$urandom_range(63, 0)] = 1'b1;
    end
    return mask;
  endfunction

  function automatic void queue_read(bit [8:0] set, bit [3:0] way, bit half, bit pair,
                                     int single_rule, int max_gap);
    cmd_t command;
    command = '{
        write: 1'b0,
        set: set,
        way: way,
        half: half,
        mask: '0,
        data: '0,
        pair: pair,
        block: 1'b0,
        poison: '0,
        block_data: '0,
        single_rule: single_rule,
        gap_before: $urandom_range(max_gap, 0)
    };
    cmd_queue.push_back(command);
    if (pair) begin
      command.half = !half;
      command.pair = 1'b0;
      command.gap_before = $urandom_range(max_gap, 0);
      cmd_queue.push_back(command);
    end
  endfunction

  function automatic void queue_write(bit [8:0] set, bit [3:0] way, bit half, bit [63:0] mask,
                                      bit [511:0] data, int max_gap);
    cmd_t command;
    command = '{
        write: 1'b1,
        set: set,
        way: way,
        half: half,
        mask: mask,
        data: data,
        pair: 1'b0,
        block: 1'b0,
        poison: '0,
        block_data: '0,
        single_rule: 0,
        gap_before: $urandom_range(max_gap, 0)
    };
    cmd_queue.push_back(command);
  endfunction

  // Whole-block write of the way pair that holds way
  function automatic void queue_block(bit [8:0] set, bit [3:0] way, int max_gap);
    cmd_t command;
    command = '{
        write: 1'b1,
        set: set,
        way: {way[3:1], 1'b0},
        half: 1'b0,
        mask: '1,
        data: '0,
        pair: 1'b0,
        block: 1'b1,
        poison: '0,
        block_data: {random_beat(), random_beat(), random_beat(), random_beat()},
        single_rule: 0,
        gap_before: $urandom_range(max_gap, 0)
    };
    cmd_queue.push_back(command);
  endfunction

  // Row-addressed forms; way[0] and half come from the bank number
  function automatic void read_row(int bank, int row, int single_rule);
    queue_read(9'(row >> 3), {3'(row), 1'(bank >> 1)}, 1'(bank), 1'b0, single_rule, 0);
  endfunction

  function automatic void write_row(int bank, int row, bit [63:0] mask, bit [511:0] data);
    queue_write(9'(row >> 3), {3'(row), 1'(bank >> 1)}, 1'(bank), mask, data, 0);
  endfunction

  function automatic void write_row_poisoned(int bank, int row, bit [63:0] mask,
                                             bit [511:0] data, bit [7:0] poison);
    queue_write(9'(row >> 3), {3'(row), 1'(bank >> 1)}, 1'(bank), mask, data, 0);
    cmd_queue[cmd_queue.size()-1].poison = poison;
  endfunction

  // Progress is judged by accepted commands, so a long queue is not a hang
  task automatic wait_idle();
    longint start;
    start = cycle;
    do begin
      @(posedge clk);
      if ((cycle - start > READ_TIMEOUT) && (cycle - last_accept_cycle > READ_TIMEOUT)) begin
        $fatal(1, "cycle %0d: unit did not go idle", cycle);
      end
    end while (busy || driving || (cmd_queue.size() != 0) || (expected.size() != 0));
  endtask

  // ===========================================================================
  // Read monitor
  // ===========================================================================

  function automatic void check_beat();
    expect_t item;
    int      dest;
    int      latency;
    bit      all_known;
    dest = int'(m_rd_dest);
    if (!expected.exists(dest)) begin
      $fatal(1, "cycle %0d: read beat for dest %0d that is not outstanding", cycle, dest);
    end
    item = expected[dest];
    expected.delete(dest);

    if (pending_second >= 0) begin
      if ((dest != pending_second) || (cycle != pending_second_cycle)) begin
        $fatal(1, "cycle %0d: pair second half %0d expected, got dest %0d", cycle, pending_second,
               dest);
      end
      pending_second = -1;
    end else if (item.pair_role == 2) begin
      $fatal(1, "cycle %0d: pair second half %0d left before its first", cycle, dest);
    end
    if (item.pair_role == 1) begin
      pending_second = item.partner;
      pending_second_cycle = cycle + 1;
    end

    if (m_rd_half !== item.half) begin
      $fatal(1, "cycle %0d: dest %0d half %0d, expected %0d", cycle, dest, m_rd_half, item.half);
    end

    all_known = 1'b1;
    for (int w = 0; w < WORDS; w++) begin
      if (!item.known[w] && !item.poison[w]) begin
        all_known = 1'b0;
        continue;
      end
      if (m_rd_word_double[w] !== item.poison[w]) begin
        $fatal(1, "cycle %0d: bank %0d row %0d word %0d double flag %0d, expected %0d", cycle,
               item.bank, item.row, w, m_rd_word_double[w], item.poison[w]);
      end
      if (!item.poison[w] && (m_rd_data[w*64+:64] !== item.data[w*64+:64])) begin
        $fatal(1, "cycle %0d: bank %0d row %0d word %0d data %h, expected %h", cycle, item.bank,
               item.row, w, m_rd_data[w*64+:64], item.data[w*64+:64]);
      end
    end
    if (all_known) begin
      if ((item.single_rule != 2) && ((|m_rd_word_single) !== item.single_rule[0])) begin
        $fatal(1, "cycle %0d: bank %0d row %0d single %b, expected %0d", cycle, item.bank,
               item.row, m_rd_word_single, item.single_rule);
      end
    end

    latency = int'(cycle - item.accept_cycle);
    last_latency = latency;
    if (latency < latency_min) latency_min = latency;
    if (latency > latency_max) latency_max = latency;
    if (beats_seen == 0) first_beat_cycle = cycle;
    last_beat_cycle = cycle;
    beats_seen++;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("head_valid %b write %b rmw %b first %b second %b ready %b busy %b", dut.head_valid,
               dut.head_write, dut.head_rmw, dut.head_pair_first, dut.head_pair_second,
               dut.queue_ready, busy);
      $fatal(1, "watchdog: run passed %0d cycles", WATCHDOG_CYCLES);
    end
    if (rst_n === 1'b1) begin
      if (m_rd_valid === 1'b1) begin
        check_beat();
      end else if (pending_second >= 0) begin
        $fatal(1, "cycle %0d: pair second half %0d did not follow its first", cycle,
               pending_second);
      end
      foreach (expected[dest]) begin
        if (cycle - expected[dest].accept_cycle > READ_TIMEOUT) begin
          $fatal(1, "cycle %0d: read dest %0d never returned", cycle, dest);
        end
      end
    end
  end

  // ===========================================================================
  // Merge monitor
  // ===========================================================================

  typedef struct {
    bit        half;
    bit [7:0]  single;
    bit [7:0]  uncorrectable;
    bit [63:0] mask;
  } merge_t;

  merge_t merges_seen[$];

  always @(posedge clk) begin
    if ((rst_n === 1'b1) && (m_mrg_valid === 1'b1)) begin
      merges_seen.push_back('{m_rd_half, m_rd_word_single, m_rd_word_double, m_mrg_mask});
    end
  end

  // A command accepted in the last cycle of a wait for idle is not yet seen
  // as busy, so a merge report is awaited on its own
  task automatic wait_merge();
    int waited;
    waited = 0;
    while ((merges_seen.size() == 0) && (waited < READ_TIMEOUT)) begin
      @(posedge clk);
      waited++;
    end
    wait_idle();
  endtask

  // Exactly one merge report since the list was cleared, of the given row
  // half and mask, with one flagged word
  function automatic void expect_merge(int bank, bit [63:0] mask, int word, bit uncorrectable,
                                       string what);
    bit [7:0] flagged;
    flagged = 8'(1 << word);
    if (merges_seen.size() != 1) begin
      $fatal(1, "%s: %0d merge reports, expected 1", what, merges_seen.size());
    end
    if ((merges_seen[0].half !== 1'(bank)) || (merges_seen[0].mask !== mask) ||
        (merges_seen[0].single !== (uncorrectable ? 8'h00 : flagged)) ||
        (merges_seen[0].uncorrectable !== (uncorrectable ? flagged : 8'h00))) begin
      $fatal(1, "%s: merge report half %0d mask %h single %b double %b, expected word %0d",
             what, merges_seen[0].half, merges_seen[0].mask, merges_seen[0].single,
             merges_seen[0].uncorrectable, word);
    end
    merges_seen.delete();
  endfunction

  // ===========================================================================
  // Traffic
  // ===========================================================================

  // Random commands over a small pool of sets, so rows are hit again soon
  function automatic void random_traffic(int commands, int bank_only, int max_gap);
    for (int i = 0; i < commands; i++) begin
      bit [8:0] set;
      bit [3:0] way;
      bit       half;
      set  = 9'($urandom_range(3, 0) * 37);
      way  = 4'($urandom_range(15, 0));
      half = 1'($urandom_range(1, 0));
      if ((bank_only >= 0) && ($urandom_range(9, 0) < 8)) begin
        way[0] = 1'(bank_only >> 1);
        half   = 1'(bank_only);
      end
      if ((bank_only < 0) && ($urandom_range(15, 0) == 0)) begin
        queue_block(set, way, max_gap);
      end else if ($urandom_range(1, 0) != 0) begin
        queue_read(set, way, half, (bank_only < 0) && ($urandom_range(2, 0) == 0), 0, max_gap);
      end else begin
        queue_write(set, way, half, random_mask(), random_beat(), max_gap);
      end
    end
  endfunction

  // ===========================================================================
  // Directed checks
  // ===========================================================================

  task automatic check_latency();
    int bank;
    int row;
    bank = 2;
    row  = 100;
    write_row(bank, row, '1, random_beat());
    write_row(bank ^ 1, row, '1, random_beat());
    wait_idle();
    read_row(bank, row, 0);
    wait_idle();
    if (last_latency != UNLOADED_LATENCY) begin
      $fatal(1, "unloaded read latency %0d, expected %0d", last_latency, UNLOADED_LATENCY);
    end
    queue_read(9'(row >> 3), {3'(row), 1'b1}, 1'b0, 1'b1, 0, 0);
    wait_idle();
    if (last_latency != UNLOADED_LATENCY) begin
      $fatal(1, "unloaded pair second-beat latency %0d, expected %0d", last_latency,
             UNLOADED_LATENCY);
    end
    $display("unloaded read latency: %0d cycles from acceptance to data beat", last_latency);

    // A read behind merges to another bank is not held up by them
    for (int i = 0; i < 3; i++) write_row(0, 200 + i, 64'h0000_0000_0000_00f0, random_beat());
    read_row(bank, row, 0);
    wait_idle();
    if (last_latency != UNLOADED_LATENCY) begin
      $fatal(1, "read behind merges to another bank took %0d cycles", last_latency);
    end
  endtask

  // Back-to-back reads of known rows, measured at the output
  task automatic measure_stream(string name, int kind, bit require_full);
    real bandwidth;
    wait_idle();
    beats_seen = 0;
    for (int i = 0; i < STREAM_BEATS; i++) begin
      bit [3:0] way;
      bit [8:0] set;
      set = 9'($urandom_range(7, 0));
      way = 4'($urandom_range(15, 0));
      case (kind)
        0: begin
          queue_read(set, way, 1'b0, 1'b1, 0, 0);
          i++;
        end
        1: queue_read(set, {way[3:1], 1'(i >> 1)}, 1'(i), 1'b0, 0, 0);
        default: begin
          queue_read(set, way, 1'($urandom_range(1, 0)), 1'($urandom_range(1, 0)), 0, 0);
        end
      endcase
    end
    wait_idle();
    bandwidth = real'(beats_seen * BEAT_BYTES) / real'(last_beat_cycle - first_beat_cycle + 1);
    $display("read bandwidth, %s: %0d beats in %0d cycles = %0.2f bytes/cycle (target %0d)", name,
             beats_seen, last_beat_cycle - first_beat_cycle + 1, bandwidth, BEAT_BYTES);
    if (require_full && (bandwidth < real'(BEAT_BYTES))) begin
      $fatal(1, "read bandwidth %0.2f below %0d bytes/cycle", bandwidth, BEAT_BYTES);
    end
  endtask

  task automatic error_round();
    int bank;
    int partner;
    int row;
    int word;
    int other;
    int bit_a;
    int bit_b;
    int kind;
    logic [71:0] original[WORDS];
    logic [71:0] corrupted;
    bit [63:0] mask;

    bank = $urandom_range(3, 0);
    partner = bank ^ 1;
    row = $urandom_range(ROWS - 1, 0);
    word = $urandom_range(7, 0);
    other = (word + $urandom_range(7, 1)) % WORDS;
    bit_a = $urandom_range(71, 0);
    bit_b = (bit_a + $urandom_range(71, 1)) % 72;
    kind = $urandom_range(6, 0);

    write_row(bank, row, '1, random_beat());
    write_row(partner, row, '1, random_beat());
    wait_idle();
    for (int w = 0; w < WORDS; w++) original[w] = peek(bank, w, row);
    mask = '0;

    case (kind)
      // Single flip: corrected, written back, then clean
      0: begin
        flip(bank, row, word, bit_a);
        read_row(bank, row, 1);
        wait_idle();
        expect_stored(bank, row, word, original[word], "single-bit write back");
        read_row(bank, row, 0);
      end
      // Single flips in two words, three reads in a row
      1: begin
        flip(bank, row, word, bit_a);
        flip(bank, row, other, bit_b);
        read_row(bank, row, 1);
        read_row(bank, row, 2);
        read_row(bank, row, 2);
        wait_idle();
        expect_stored(bank, row, word, original[word], "single-bit write back");
        expect_stored(bank, row, other, original[other], "single-bit write back");
        read_row(bank, row, 0);
      end
      // Double flip: reported and left in place, kept uncorrectable by a
      // partial write, cleared by a whole-word write
      2: begin
        flip(bank, row, word, bit_a);
        flip(bank, row, word, bit_b);
        corrupted = peek(bank, word, row);
        ref_poison[bank][row][word] = 1'b1;
        read_row(bank, row, 0);
        wait_idle();
        expect_stored(bank, row, word, corrupted, "double-bit word");
        mask[word*8+$urandom_range(7, 0)] = 1'b1;
        merges_seen.delete();
        write_row(bank, row, mask, random_beat());
        wait_merge();
        expect_merge(bank, mask, word, 1'b1, "merge into a double-bit word");
        read_row(bank, row, 0);
        mask = '0;
        mask[word*8+:8] = 8'hff;
        write_row(bank, row, mask, random_beat());
        read_row(bank, row, 0);
      end
      // Single flip, read, then a whole-word write of the same word: the
      // write back must not undo the write
      3: begin
        flip(bank, row, word, bit_a);
        mask[word*8+:8] = 8'hff;
        read_row(bank, row, 1);
        write_row(bank, row, mask, random_beat());
        read_row(bank, row, 0);
        wait_idle();
        read_row(bank, row, 0);
      end
      // Single flip, read, then a write of another word: the flipped word is
      // still written back
      4: begin
        flip(bank, row, word, bit_a);
        mask[other*8+:8] = 8'hff;
        read_row(bank, row, 1);
        write_row(bank, row, mask, random_beat());
        wait_idle();
        expect_stored(bank, row, word, original[word], "write back beside a write");
        read_row(bank, row, 0);
      end
      // Single flip repaired by a merge into the same row
      5: begin
        flip(bank, row, word, bit_a);
        mask[(($urandom_range(1, 0)!=0)?word : other)*8+$urandom_range(7, 0)] = 1'b1;
        merges_seen.delete();
        write_row(bank, row, mask, random_beat());
        wait_merge();
        expect_merge(bank, mask, word, 1'b0, "merge over a single-bit word");
        read_row(bank, row, 0);
      end
      // Flips in both halves of a line read as a pair
      default: begin
        flip(bank, row, word, bit_a);
        flip(partner, row, other, bit_b);
        queue_read(9'(row >> 3), {3'(row), 1'(bank >> 1)}, 1'(bank), 1'b1, 1, 0);
        wait_idle();
        read_row(bank, row, 0);
        read_row(partner, row, 0);
      end
    endcase
    wait_idle();
  endtask

  // Poisoned words of a whole-word write and of a merge read as
  // uncorrectable, and a whole-word write clears them
  task automatic poison_round();
    int bank;
    int row;
    int word;
    int other;
    bit [63:0] mask;
    bank = $urandom_range(3, 0);
    row = $urandom_range(ROWS - 1, 0);
    word = $urandom_range(7, 0);
    other = (word + $urandom_range(7, 1)) % WORDS;
    write_row(bank, row, '1, random_beat());
    wait_idle();

    mask = '0;
    mask[word*8+:8] = 8'hff;
    write_row_poisoned(bank, row, mask, random_beat(), 8'(1 << word));
    read_row(bank, row, 0);
    wait_idle();

    mask = '0;
    mask[other*8+$urandom_range(7, 0)] = 1'b1;
    merges_seen.delete();
    write_row_poisoned(bank, row, mask, random_beat(), 8'(1 << other));
    wait_merge();
    expect_merge(bank, mask, word, 1'b1, "merge beside a poisoned word");
    read_row(bank, row, 0);
    wait_idle();

    mask = '0;
    mask[word*8+:8] = 8'hff;
    mask[other*8+:8] = 8'hff;
    write_row(bank, row, mask, random_beat());
    read_row(bank, row, 0);
    wait_idle();
  endtask

  // Reset in the middle of random traffic
  task automatic reset_round();
    longint release_cycle;
    random_traffic(4000, -1, $urandom_range(2, 0));
    repeat ($urandom_range(600, 50)) @(posedge clk);
    abort_traffic = 1'b1;
    rst_n <= 1'b0;
    @(posedge clk);
    cmd_queue.delete();
    repeat (3) @(posedge clk);

    // Discard what was in flight, and forget words that recent writes touched
    expected.delete();
    pending_second = -1;
    open_pair = -1;
    foreach (recent_writes[i]) begin
      for (int w = 0; w < WORDS; w++) begin
        if (recent_writes[i].words[w]) begin
          ref_known[recent_writes[i].bank][recent_writes[i].row][w]  = 1'b0;
          ref_poison[recent_writes[i].bank][recent_writes[i].row][w] = 1'b0;
        end
      end
    end
    recent_writes.delete();
    abort_traffic = 1'b0;

    // Command offered while in reset, taken in the first cycle out of it
    write_row(1, 17, '1, random_beat());
    read_row(1, 17, 0);
    repeat (2) @(posedge clk);
    release_cycle = cycle;
    rst_n <= 1'b1;
    wait_idle();
    if (last_accept_cycle != release_cycle + 2) begin
      $fatal(1, "first command after reset taken in cycle %0d, reset released in %0d",
             last_accept_cycle - 1, release_cycle);
    end
    random_traffic(500, -1, 1);
    wait_idle();
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    cycle = 0;
    dest_count = 0;
    abort_traffic = 1'b0;
    driving = 1'b0;
    open_pair = -1;
    pending_second = -1;
    beats_seen = 0;
    latency_min = 1 << 30;
    latency_max = 0;
    errors_injected = 0;
    s_cmd_set <= '0;
    s_cmd_way <= '0;
    s_cmd_half <= 1'b0;
    s_cmd_mask <= '0;
    s_cmd_data <= '0;
    s_cmd_dest <= '0;
    s_cmd_poison <= '0;
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Random state, then random traffic with random masks
    random_traffic(RANDOM_CMDS, -1, 2);
    wait_idle();
    $display("random traffic: %0d commands", RANDOM_CMDS);

    // Bursts on one bank at a time
    for (int bank = 0; bank < BANKS; bank++) random_traffic(BURST_CMDS / BANKS, bank, 0);
    wait_idle();
    $display("one-bank bursts: %0d commands", BURST_CMDS);

    check_latency();

    // Bandwidth over rows that are all known
    for (int set = 0; set < 8; set++) begin
      for (int way = 0; way < 16; way++) begin
        queue_write(9'(set), 4'(way), 1'b0, '1, random_beat(), 0);
        queue_write(9'(set), 4'(way), 1'b1, '1, random_beat(), 0);
      end
    end
    wait_idle();
    measure_stream("line pairs over random ways", 0, 1'b1);
    measure_stream("single beats over the four banks", 1, 1'b1);
    measure_stream("random halves, pairs and singles", 2, 1'b0);

    for (int i = 0; i < ERROR_ROUNDS; i++) error_round();
    $display("error injection: %0d rounds, %0d bit flips", ERROR_ROUNDS, errors_injected);

    for (int i = 0; i < POISON_ROUNDS; i++) poison_round();
    $display("poisoned writes: %0d rounds", POISON_ROUNDS);

    for (int i = 0; i < RESET_ROUNDS; i++) reset_round();
    $display("reset under traffic: %0d rounds", RESET_ROUNDS);

    $display("read latency over the run: %0d to %0d cycles", latency_min, latency_max);
    $display("TEST PASSED");
    $finish;
  end

endmodule
