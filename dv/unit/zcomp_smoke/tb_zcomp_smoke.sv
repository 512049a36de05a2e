// =============================================================================
// tb_zcomp_smoke.sv
// Directed smoke test of the depth compressor
// =============================================================================


module tb_zcomp_smoke;

  localparam TAG_WIDTH = 8;
  localparam CASES = 11;
  localparam WATCHDOG_CYCLES = 5000;

  // ===========================================================================
  // Clock, reset and the unit
  // ===========================================================================

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #1 clk = ~clk;

  reg                  s_valid;
  wire                 s_ready;
  reg  [        511:0] s_data;
  reg  [          1:0] s_poison;
  reg  [          1:0] s_format;
  reg  [         31:0] s_clear;
  reg  [TAG_WIDTH-1:0] s_tag;
  wire                 m_valid;
  reg                  m_ready;
  wire [          3:0] m_code;
  wire [          3:0] m_sectors;
  wire [          1:0] m_beat;
  wire                 m_last;
  wire [        511:0] m_data;
  wire [          1:0] m_poison;
  wire [TAG_WIDTH-1:0] m_tag;

  thb_zcomp #(
      .TAG_WIDTH(TAG_WIDTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  (s_valid),
      .s_ready  (s_ready),
      .s_data   (s_data),
      .s_poison (s_poison),
      .s_format (s_format),
      .s_clear  (s_clear),
      .s_tag    (s_tag),
      .m_valid  (m_valid),
      .m_ready  (m_ready),
      .m_code   (m_code),
      .m_sectors(m_sectors),
      .m_beat   (m_beat),
      .m_last   (m_last),
      .m_data   (m_data),
      .m_poison (m_poison),
      .m_tag    (m_tag)
  );

  // ===========================================================================
  // Cases and their hand-derived results
  // ===========================================================================

  logic  [2047:0] blk_data   [CASES];
  logic  [   1:0] blk_format [CASES];
  logic  [  31:0] blk_clear  [CASES];
  logic  [   7:0] blk_poison [CASES];
  logic  [   3:0] exp_code   [CASES];
  logic  [   3:0] exp_sectors[CASES];
  logic  [2047:0] exp_payload[CASES];
  string          blk_name   [CASES];

  function automatic void put24(int c, int x, int y, logic [31:0] value);
    blk_data[c][(8*y+x)*32+:32] = value;
  endfunction

  function automatic void put16(int c, int x, int y, logic [15:0] value);
    blk_data[c][(16*y+x)*16+:16] = value;
  endfunction

  task automatic build_cases;
    logic [31:0] noise;
    logic [ 2:0] bp_entry;
    for (int c = 0; c < CASES; c++) begin
      blk_data[c]    = '0;
      blk_format[c]  = 2'd1;
      blk_clear[c]   = 32'h0;
      blk_poison[c]  = 8'h00;
      exp_sectors[c] = 4'd1;
      exp_payload[c] = '0;
    end

    // Every pixel equals the clear value
    blk_name[0]  = "clear";
    blk_clear[0] = 32'h00ab_cdef;
    for (int y = 0; y < 8; y++) for (int x = 0; x < 8; x++) put24(0, x, y, 32'h00ab_cdef);
    exp_code[0]    = 4'h1;
    exp_sectors[0] = 4'd0;

    // Constant block: one plane with zero differentials
    blk_name[1] = "constant";
    for (int y = 0; y < 8; y++) for (int x = 0; x < 8; x++) put24(1, x, y, 32'h0012_3456);
    exp_code[1] = 4'h2;
    exp_payload[1][23:0] = 24'h12_3456;

    // Exact plane 0x100000 + 3x + 5y
    blk_name[2] = "plane";
    for (int y = 0; y < 8; y++)
      for (int x = 0; x < 8; x++) put24(2, x, y, 32'h0010_0000 + 3 * x + 5 * y);
    exp_code[2] = 4'h2;
    exp_payload[2][23:0] = 24'h10_0000;
    exp_payload[2][43:24] = 20'd3;
    exp_payload[2][63:44] = 20'd5;

    // Plane with a step of 1.5 in x: steps 1, 2, 1, 2, so Dx is 1 and the
    // pixels at x = 2, 4, 6 carry a correction bit
    blk_name[3] = "plane with corrections";
    for (int y = 0; y < 8; y++)
      for (int x = 0; x < 8; x++) put24(3, x, y, 32'h0020_0000 + (3 * x) / 2 + 2 * y);
    exp_code[3] = 4'h2;
    exp_payload[3][23:0] = 24'h20_0000;
    exp_payload[3][43:24] = 20'd1;
    exp_payload[3][63:44] = 20'd2;
    for (int y = 0; y < 8; y++) for (int x = 2; x < 8; x += 2) exp_payload[3][64+8*y+x-1] = 1'b1;

    // Vertical edge between x = 3 and x = 4: planes A (UL) and B (LR), four
    // pixels each per row, row form with every entry 4
    blk_name[4] = "two planes";
    for (int y = 0; y < 8; y++)
      for (int x = 0; x < 8; x++) put24(4, x, y, (x < 4) ? 32'h00f0_0000 : 32'h00e8_0000);
    exp_code[4] = 4'h3;
    exp_payload[4][0] = 1'b0;
    for (int k = 0; k < 8; k++) begin
      bp_entry = 3'd4;
      exp_payload[4][1+3*k+1+:3] = bp_entry;
    end
    exp_payload[4][48:27] = 22'h30_0000;
    exp_payload[4][69:49] = 21'h08_0000;

    // Four constant subtiles: no 8 by 8 fit, one plane per subtile
    blk_name[5] = "four subtiles";
    for (int y = 0; y < 8; y++)
      for (int x = 0; x < 8; x++)
        put24(5, x, y, 32'h00e0_0000 + 32'h0001_0000 * ((y / 4) * 2 + x / 4));
    exp_code[5] = 4'h4;
    for (int q = 0; q < 4; q++) exp_payload[5][64*q+:21] = 21'(32'h0001_0000 * q);

    // D32F ramp: offsets from the minimum equal the raster index
    blk_name[6]   = "d32f offsets";
    blk_format[6] = 2'd2;
    for (int y = 0; y < 8; y++)
      for (int x = 0; x < 8; x++) put24(6, x, y, 32'h3f80_0000 + 8 * y + x);
    exp_code[6] = 4'h6;
    exp_sectors[6] = 4'd4;
    exp_payload[6][31:0] = 32'h3f80_0000;
    exp_payload[6][63:32] = 32'h3f80_003f;
    for (int p = 0; p < 64; p++) exp_payload[6][64+12*p+:12] = 12'(p);

    // D16 plane over both halves, 1000 + 2x + 7y
    blk_name[7]   = "d16 plane";
    blk_format[7] = 2'd0;
    for (int y = 0; y < 8; y++)
      for (int x = 0; x < 16; x++) put16(7, x, y, 16'(1000 + 2 * x + 7 * y));
    exp_code[7] = 4'h2;
    exp_payload[7][23:0] = 24'd1000;
    exp_payload[7][43:24] = 20'd2;
    exp_payload[7][63:44] = 20'd7;
    exp_payload[7][128+:24] = 24'd1016;
    exp_payload[7][128+24+:20] = 20'd2;
    exp_payload[7][128+44+:20] = 20'd7;

    // Noise with the minimum, the maximum and the midpoint present
    blk_name[8] = "noise";
    noise = 32'h1234_5678;
    for (int y = 0; y < 8; y++)
      for (int x = 0; x < 8; x++) begin
        noise = {noise[30:0], noise[31] ^ noise[21] ^ noise[1] ^ noise[0]};
        put24(8, x, y, {8'd0, noise[23:0]});
      end
    put24(8, 0, 0, 32'h0000_0000);
    put24(8, 5, 2, 32'h00ff_ffff);
    put24(8, 3, 6, 32'h0080_0000);
    exp_code[8] = 4'h0;
    exp_sectors[8] = 4'd8;
    exp_payload[8] = blk_data[8];

    // Poisoned sector 5 forces raw storage
    blk_name[9] = "poisoned";
    for (int y = 0; y < 8; y++) for (int x = 0; x < 8; x++) put24(9, x, y, 32'h0012_3456);
    blk_poison[9] = 8'b0010_0000;
    exp_code[9] = 4'h0;
    exp_sectors[9] = 4'd8;
    exp_payload[9] = blk_data[9];

    // A D24 word with a nonzero upper byte only fits CLEAR or RAW
    blk_name[10] = "upper byte";
    for (int y = 0; y < 8; y++) for (int x = 0; x < 8; x++) put24(10, x, y, 32'h0112_3456);
    exp_code[10] = 4'h0;
    exp_sectors[10] = 4'd8;
    exp_payload[10] = blk_data[10];
  endtask

  // ===========================================================================
  // Driver and monitor
  // ===========================================================================

  int sent_blocks;
  int checked_blocks;
  int total_blocks;
  int cycle;
  int ready_low_cycles;
  bit random_gaps;
  bit measure_ready;

  // Inputs change on the falling edge, so s_ready seen there is the value
  // the next rising edge samples.
  task automatic send_block(int c, int tag);
    for (int b = 0; b < 4; b++) begin
      while (random_gaps && ($urandom % 4 == 0)) begin
        s_valid = 1'b0;
        @(negedge clk);
      end
      s_valid  = 1'b1;
      s_data   = blk_data[c][512*b+:512];
      s_poison = blk_poison[c][2*b+:2];
      s_format = (b == 0) ? blk_format[c] : 2'bxx;
      s_clear  = (b == 0) ? blk_clear[c] : 32'hxxxx_xxxx;
      s_tag    = (b == 0) ? TAG_WIDTH'(tag) : 'x;
      while (!s_ready) begin
        if (measure_ready) ready_low_cycles++;
        @(negedge clk);
      end
      @(negedge clk);
    end
    s_valid = 1'b0;
    sent_blocks++;
  endtask

  int expect_case[$];

  // Latency of the first block, last input beat to first output beat
  int first_last_in = -1;
  int first_out = -1;
  int in_beats = 0;

  always @(posedge clk) begin
    if (rst_n && s_valid && s_ready) begin
      in_beats <= in_beats + 1;
      if (in_beats == 3) first_last_in <= cycle;
    end
    if (rst_n && m_valid && first_out < 0) first_out <= cycle;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  int beat_seen;

  always @(negedge clk) begin
    if (rst_n && m_valid && m_ready) begin
      int c;
      int beats;
      c = expect_case[0];
      beats = (exp_sectors[c] == 0) ? 1 : (int'(exp_sectors[c]) + 1) / 2;
      if (m_code !== exp_code[c] || m_sectors !== exp_sectors[c]) begin
        $display("case %0d (%s): code %h sectors %0d, expected %h %0d", c, blk_name[c], m_code,
                 m_sectors, exp_code[c], exp_sectors[c]);
        $fatal(1, "mismatch");
      end
      if (m_beat !== 2'(beat_seen) || m_last !== (beat_seen == beats - 1)) begin
        $display("case %0d (%s): beat %0d last %b, expected beat %0d of %0d", c, blk_name[c],
                 m_beat, m_last, beat_seen, beats);
        $fatal(1, "mismatch");
      end
      if (m_data !== exp_payload[c][512*beat_seen+:512]) begin
        $display("case %0d (%s) beat %0d data\n  got %h\n  exp %h", c, blk_name[c], beat_seen,
                 m_data, exp_payload[c][512*beat_seen+:512]);
        $fatal(1, "mismatch");
      end
      if (m_poison !== blk_poison[c][2*beat_seen+:2]) begin
        $display("case %0d (%s): poison %b", c, blk_name[c], m_poison);
        $fatal(1, "mismatch");
      end
      if (m_tag !== TAG_WIDTH'(checked_blocks)) begin
        $display("case %0d (%s): tag %0d, expected %0d", c, blk_name[c], m_tag, checked_blocks);
        $fatal(1, "mismatch");
      end
      if (m_last) begin
        void'(expect_case.pop_front());
        checked_blocks++;
        beat_seen = 0;
      end else begin
        beat_seen++;
      end
    end
  end

  bit random_ready;

  always @(posedge clk) begin
    m_ready <= random_ready ? ($urandom % 3 != 0) : 1'b1;
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    s_valid          = 1'b0;
    m_ready          = 1'b1;
    random_gaps      = 1'b0;
    random_ready     = 1'b0;
    measure_ready    = 1'b0;
    sent_blocks      = 0;
    checked_blocks   = 0;
    beat_seen        = 0;
    cycle            = 0;
    ready_low_cycles = 0;
    build_cases();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Back to back with the output always ready: the input never waits
    measure_ready = 1'b1;
    for (int c = 0; c < CASES; c++) begin
      expect_case.push_back(c);
      send_block(c, sent_blocks);
    end
    measure_ready = 1'b0;
    wait (checked_blocks == CASES);
    if (ready_low_cycles != 0) begin
      $display("s_ready was low for %0d cycles of back-to-back input", ready_low_cycles);
      $fatal(1, "throughput");
    end

    // Gaps on the input and back-pressure on the output
    random_gaps  = 1'b1;
    random_ready = 1'b1;
    for (int round = 0; round < 3; round++) begin
      for (int c = 0; c < CASES; c++) begin
        expect_case.push_back(c);
        send_block(c, sent_blocks);
      end
    end
    wait (checked_blocks == 4 * CASES);
    repeat (10) @(posedge clk);
    if (m_valid) $fatal(1, "extra output block");
    $display("%0d blocks checked, latency %0d cycles", checked_blocks, first_out - first_last_in);
    $display("TEST PASSED");
    $finish;
  end

endmodule
