// =============================================================================
// tb_l2_scrub.sv
// Unit testbench for the L2 data scrubber
// =============================================================================

`include "thb_defs.vh"

`define L2D_MEM(b, w) u_data.gen_bank[b].u_bank.gen_word[w].u_ram.mem_reg

module tb_l2_scrub;

  // ===========================================================================
  // Parameters and DUT
  // ===========================================================================

  localparam DEST_W = 16;
  localparam LINES = 8192;
  localparam WORDS = 8;
  localparam INTERVAL = 3;
  localparam SINGLE_LINES = 60;
  localparam DOUBLE_LINES = 30;
  localparam HIDDEN_LINES = 20;
  localparam HIDDEN_SINGLE_LINES = 20;
  localparam WATCHDOG_CYCLES = 600000;

  logic                        clk;
  logic                        rst_n;
  logic                        cfg_enable;
  logic [`THB_CFG_SCRUB_W-1:0] cfg_interval;
  logic                        query_valid;
  logic                        query_ready;
  logic [   `THB_L2_SET_W-1:0] query_set;
  logic [   `THB_L2_WAY_W-1:0] query_way;
  logic                        answer_valid;
  logic [ `THB_L2_SECTORS-1:0] answer_sectors;
  logic                        scrub_cmd_valid;
  logic [   `THB_L2_SET_W-1:0] scrub_cmd_set;
  logic [   `THB_L2_WAY_W-1:0] scrub_cmd_way;
  logic                        scrub_cmd_half;
  logic                        scrub_cmd_pair;
  logic                        result_valid;
  logic                        result_ready;
  logic [   `THB_L2_SET_W-1:0] result_set;
  logic [   `THB_L2_WAY_W-1:0] result_way;
  logic                        result_single;
  logic [ `THB_L2_SECTORS-1:0] result_double;
  logic                        scrub_busy;

  // Data port, shared by the preload and the scrubber
  logic                        preload;
  logic                        tb_cmd_valid;
  logic [   `THB_L2_SET_W-1:0] tb_cmd_set;
  logic [   `THB_L2_WAY_W-1:0] tb_cmd_way;
  logic                        tb_cmd_half;
  logic [     `THB_BEAT_W-1:0] tb_cmd_data;
  logic                        cmd_valid;
  logic                        cmd_ready;
  logic                        rd_valid;
  logic [     `THB_BEAT_W-1:0] rd_data;
  logic [          DEST_W-1:0] rd_dest;
  logic                        rd_half;
  logic [   `THB_POISON_W-1:0] rd_word_single;
  logic [   `THB_POISON_W-1:0] rd_word_double;
  logic                        data_busy;

  assign cmd_valid = preload ? tb_cmd_valid : scrub_cmd_valid;

  thb_l2_scrub u_scrub (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_enable      (cfg_enable),
      .cfg_interval    (cfg_interval),
      .m_query_valid   (query_valid),
      .m_query_ready   (query_ready),
      .m_query_set     (query_set),
      .m_query_way     (query_way),
      .s_answer_valid  (answer_valid),
      .s_answer_sectors(answer_sectors),
      .m_cmd_valid     (scrub_cmd_valid),
      .m_cmd_ready     (cmd_ready && !preload),
      .m_cmd_set       (scrub_cmd_set),
      .m_cmd_way       (scrub_cmd_way),
      .m_cmd_half      (scrub_cmd_half),
      .m_cmd_pair      (scrub_cmd_pair),
      .s_rd_valid      (rd_valid),
      .s_rd_half       (rd_half),
      .s_rd_word_single(rd_word_single),
      .s_rd_word_double(rd_word_double),
      .m_result_valid  (result_valid),
      .m_result_ready  (result_ready),
      .m_result_set    (result_set),
      .m_result_way    (result_way),
      .m_result_single (result_single),
      .m_result_double (result_double),
      .busy            (scrub_busy)
  );

  thb_l2_data #(
      .DEST_W(DEST_W)
  ) u_data (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_cmd_valid     (cmd_valid),
      .s_cmd_ready     (cmd_ready),
      .s_cmd_write     (preload),
      .s_cmd_set       (preload ? tb_cmd_set : scrub_cmd_set),
      .s_cmd_way       (preload ? tb_cmd_way : scrub_cmd_way),
      .s_cmd_half      (preload ? tb_cmd_half : scrub_cmd_half),
      .s_cmd_mask      ({`THB_MASK_W{preload}}),
      .s_cmd_data      (tb_cmd_data),
      .s_cmd_pair      (!preload && scrub_cmd_pair),
      .s_cmd_dest      ({DEST_W{1'b0}}),
      .s_cmd_block     (1'b0),
      .s_cmd_poison    ({`THB_POISON_W{1'b0}}),
      .s_side_write    (1'b0),
      .s_side_bank     (2'd0),
      .s_side_data     ({`THB_BEAT_W{1'b0}}),
      .side_room       (),
      .m_rd_valid      (rd_valid),
      .m_rd_data       (rd_data),
      .m_rd_dest       (rd_dest),
      .m_rd_half       (rd_half),
      .m_rd_word_single(rd_word_single),
      .m_rd_word_double(rd_word_double),
      .m_mrg_valid     (),
      .m_mrg_mask      (),
      .busy            (data_busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Tag model and expectations
  // ===========================================================================

  bit     [3:0] line_sectors     [LINES];
  bit           exp_single       [LINES];
  bit     [3:0] exp_double       [LINES];
  bit           reported         [LINES];
  longint       cycle;
  int           next_line;
  int           lines_read;
  int           results_seen;
  longint       last_query_cycle;
  int           answer_delay;
  int           answer_line;

  `include "thb_l2_data_backdoor.svh"

  // Bank and row of one half of a line, line = {set, way}
  function automatic int bank_of(int line, int half);
    return ((line & 1) << 1) | half;
  endfunction

  function automatic int row_of(int line);
    return ((line >> 4) << 3) | ((line >> 1) & 7);
  endfunction

  function automatic void flip(int line, int half, int word, int bit_index);
    logic [71:0] value;
    value = peek(bank_of(line, half), word, row_of(line));
    value[bit_index] = ~value[bit_index];
    poke(bank_of(line, half), word, row_of(line), value);
  endfunction

  // Query and answer
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: run passed %0d cycles", WATCHDOG_CYCLES);
    query_ready  <= ($urandom_range(3, 0) != 0);
    result_ready <= ($urandom_range(3, 0) != 0);
    answer_valid <= 1'b0;
    if (!rst_n) begin
      answer_delay <= -1;
    end else begin
      if (query_valid && query_ready) begin
        int line;
        line = int'({query_set, query_way});
        if (line != next_line) $fatal(1, "query for line %0d, expected %0d", line, next_line);
        if ((last_query_cycle >= 0) && (cycle - last_query_cycle < INTERVAL)) begin
          $fatal(1, "queries %0d cycles apart, interval %0d", cycle - last_query_cycle, INTERVAL);
        end
        last_query_cycle <= cycle;
        next_line <= (line + 1) % LINES;
        answer_line <= line;
        answer_delay <= $urandom_range(2, 0);
      end else if (answer_delay == 0) begin
        answer_valid   <= 1'b1;
        answer_sectors <= line_sectors[answer_line];
        answer_delay   <= -1;
      end else if (answer_delay > 0) begin
        answer_delay <= answer_delay - 1;
      end
    end
  end

  // Reads and results
  always @(posedge clk) begin
    if (rst_n && !preload) begin
      if (scrub_cmd_valid && cmd_ready) begin
        int line;
        line = int'({scrub_cmd_set, scrub_cmd_way});
        if (line_sectors[line] == 4'd0) $fatal(1, "read of line %0d, which is not valid", line);
        if (scrub_cmd_half) lines_read++;
      end
      if (result_valid && result_ready) begin
        int line;
        line = int'({result_set, result_way});
        if ((result_single !== exp_single[line]) || (result_double !== exp_double[line])) begin
          $fatal(1, "line %0d result single %0d double %b, expected %0d %b", line, result_single,
                 result_double, exp_single[line], exp_double[line]);
        end
        if (reported[line]) $fatal(1, "line %0d reported twice", line);
        reported[line] = 1'b1;
        results_seen++;
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  task automatic preload_lines();
    preload = 1'b1;
    for (int line = 0; line < LINES; line++) begin
      if (line_sectors[line] == 4'd0) continue;
      for (int half = 0; half < 2; half++) begin
        tb_cmd_valid <= 1'b1;
        tb_cmd_set   <= 9'(line >> 4);
        tb_cmd_way   <= 4'(line);
        tb_cmd_half  <= 1'(half);
        for (int i = 0; i < 16; i++) tb_cmd_data[i*32+:32] <= $urandom();
        do @(posedge clk); while (!cmd_ready);
      end
    end
    tb_cmd_valid <= 1'b0;
    do @(posedge clk); while (data_busy);
    preload = 1'b0;
  endtask

  // One error of each kind on distinct valid lines
  task automatic inject_errors();
    int line;
    int half;
    int word;
    int bit_a;
    int sector;
    for (int i = 0; i < SINGLE_LINES + DOUBLE_LINES + HIDDEN_LINES; i++) begin
      do
      line = $urandom_range(LINES - 1, 0);
      while ((line_sectors[line] == 4'd0) || exp_single[line] || (exp_double[line] != 0));
      half   = $urandom_range(1, 0);
      word   = $urandom_range(7, 0);
      sector = 2 * half + word / 4;
      bit_a  = $urandom_range(71, 0);
      if (i < SINGLE_LINES) begin
        flip(line, half, word, bit_a);
        exp_single[line] = line_sectors[line][sector];
      end else begin
        // Uncorrectable word in a valid sector, then in one the tag holds
        // invalid, which must not be reported
        if ((i >= SINGLE_LINES + DOUBLE_LINES) && (line_sectors[line] == 4'hf)) continue;
        while (line_sectors[line][sector] != (i < SINGLE_LINES + DOUBLE_LINES)) begin
          half   = $urandom_range(1, 0);
          word   = $urandom_range(7, 0);
          sector = 2 * half + word / 4;
        end
        flip(line, half, word, bit_a);
        flip(line, half, word, (bit_a + $urandom_range(71, 1)) % 72);
        if (line_sectors[line][sector]) exp_double[line][sector] = 1'b1;
      end
    end

    // Correctable word in a sector the tag holds invalid, which must not be
    // reported either
    for (int i = 0; i < HIDDEN_SINGLE_LINES; i++) begin
      do
      line = $urandom_range(LINES - 1, 0);
      while ((line_sectors[line] == 4'd0) || (line_sectors[line] == 4'hf) || exp_single[line] ||
             (exp_double[line] != 0));
      do sector = $urandom_range(3, 0); while (line_sectors[line][sector]);
      half = sector / 2;
      word = 4 * (sector % 2) + $urandom_range(3, 0);
      flip(line, half, word, $urandom_range(71, 0));
    end
  endtask

  task automatic check_walk();
    for (int line = 0; line < LINES; line++) begin
      if ((exp_single[line] || (exp_double[line] != 0)) && !reported[line]) begin
        $fatal(1, "line %0d had an error that was not reported", line);
      end
    end
  endtask

  initial begin
    int valid_lines;
    int expected_results;
    cycle = 0;
    next_line = 0;
    lines_read = 0;
    results_seen = 0;
    last_query_cycle = -1;
    answer_delay = -1;
    preload = 1'b1;
    tb_cmd_valid = 1'b0;
    cfg_enable = 1'b0;
    cfg_interval = INTERVAL;
    valid_lines = 0;
    for (int line = 0; line < LINES; line++) begin
      line_sectors[line] = ($urandom_range(2, 0) == 0) ? 4'($urandom_range(15, 1)) : 4'd0;
      if (line_sectors[line] != 0) valid_lines++;
    end
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    preload_lines();
    inject_errors();
    expected_results = 0;
    for (int line = 0; line < LINES; line++) begin
      if (exp_single[line] || (exp_double[line] != 0)) expected_results++;
    end

    // Nothing happens while disabled
    repeat (50) @(posedge clk);
    if (last_query_cycle >= 0) $fatal(1, "query while disabled");

    // One whole walk
    cfg_enable <= 1'b1;
    wait (next_line == LINES - 1);
    wait (next_line == 0);
    wait (!scrub_busy);
    cfg_enable <= 1'b0;
    @(posedge clk);
    wait (!scrub_busy && !data_busy);
    repeat (5) @(posedge clk);
    check_walk();
    if (lines_read != valid_lines) begin
      $fatal(1, "%0d lines read, %0d valid", lines_read, valid_lines);
    end
    if (results_seen != expected_results) begin
      $fatal(1, "%0d results, expected %0d", results_seen, expected_results);
    end
    $display("walk: %0d lines, %0d read, %0d results in %0d cycles", LINES, lines_read,
             results_seen, cycle);

    // Single-bit errors were written back by the data array
    for (int line = 0; line < LINES; line++) exp_single[line] = 1'b0;
    for (int line = 0; line < LINES; line++) reported[line] = 1'b0;
    results_seen = 0;
    lines_read   = 0;
    cfg_enable <= 1'b1;
    wait (next_line == LINES - 1);
    wait (next_line == 0);
    wait (!scrub_busy);
    cfg_enable <= 1'b0;
    @(posedge clk);
    wait (!scrub_busy && !data_busy);
    repeat (5) @(posedge clk);
    check_walk();
    $display("second walk: %0d results, single-bit errors all written back", results_seen);

    // Reset in mid-walk starts again at line 0
    for (int line = 0; line < LINES; line++) reported[line] = 1'b0;
    cfg_enable <= 1'b1;
    repeat ($urandom_range(3000, 500)) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    next_line = 0;
    last_query_cycle = -1;
    for (int line = 0; line < LINES; line++) reported[line] = 1'b0;
    rst_n <= 1'b1;
    wait (next_line == 200);
    $display("reset in mid-walk: walk restarted at line 0");

    $display("TEST PASSED");
    $finish;
  end

endmodule
