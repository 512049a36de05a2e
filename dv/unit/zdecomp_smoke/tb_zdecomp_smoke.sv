// =============================================================================
// tb_zdecomp_smoke.sv
// Directed bring-up test of thb_zdecomp
// =============================================================================

`include "thb_defs.vh"

module tb_zdecomp_smoke;

  localparam int TAG_W = 8;
  localparam longint WATCHDOG_CYCLES = 20000;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic             clk;
  logic             rst_n;
  logic             s_valid;
  logic             s_ready;
  logic [      3:0] s_code;
  logic [      1:0] s_format;
  logic [     31:0] s_clear;
  logic             s_line;
  logic [TAG_W-1:0] s_tag;
  logic [   2047:0] s_data;
  logic [      7:0] s_poison;
  logic             m_valid;
  logic             m_ready;
  logic [      1:0] m_beat;
  logic             m_last;
  logic [    511:0] m_data;
  logic             m_poison;
  logic [TAG_W-1:0] m_tag;

  thb_zdecomp #(
      .TAG_WIDTH(TAG_W)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (s_valid),
      .s_ready (s_ready),
      .s_code  (s_code),
      .s_format(s_format),
      .s_clear (s_clear),
      .s_line  (s_line),
      .s_tag   (s_tag),
      .s_data  (s_data),
      .s_poison(s_poison),
      .m_valid (m_valid),
      .m_ready (m_ready),
      .m_beat  (m_beat),
      .m_last  (m_last),
      .m_data  (m_data),
      .m_poison(m_poison),
      .m_tag   (m_tag)
  );

  // ===========================================================================
  // Clock and watchdog
  // ===========================================================================

  longint cycle = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  // ===========================================================================
  // Cases
  // ===========================================================================

  typedef struct {
    string         name;
    logic [3:0]    code;
    logic [1:0]    fmt;
    logic [31:0]   clear;
    logic          line;
    int            beats;
    logic [2047:0] payload;
    logic [7:0]    poison;
    logic [2047:0] want;
    logic          want_poison;
  } case_t;

  case_t cases[$];

  // D24 word (x, y) of a block image
  function automatic void put_d24(ref logic [2047:0] blk, input int x, input int y,
                                  input logic [31:0] value);
    blk[256*y+32*x+:32] = value;
  endfunction

  // Plane of the P1_8X8 cases: ref 1000, Dx 3, Dy -2, corrections at (1,0)
  // and (0,1), worked through the traversal by hand.
  function automatic logic [31:0] plane_value(int x, int y);
    if (y == 0) return (x == 0) ? 32'd1000 : 32'(1004 + 3 * (x - 1));
    return 32'(999 - 2 * (y - 1) + 3 * x);
  endfunction

  function automatic case_t make_case(string name, logic [3:0] code, logic [1:0] fmt, int beats);
    case_t c;
    c.name = name;
    c.code = code;
    c.fmt = fmt;
    c.clear = 32'd0;
    c.line = 1'b0;
    c.beats = beats;
    c.payload = '0;
    c.poison = 8'd0;
    c.want = '0;
    c.want_poison = 1'b0;
    return c;
  endfunction

  task automatic build_cases();
    case_t c;

    // CLEAR, D24: the whole clear word in every pixel
    c = make_case("clear_d24", `THB_ZCODE_CLEAR, `THB_ZFMT_D24, 1);
    c.clear = 32'h00ab_cdef;
    c.payload[511:0] = {16{32'hdead_beef}};
    for (int w = 0; w < 64; w++) c.want[32*w+:32] = 32'h00ab_cdef;
    cases.push_back(c);

    // CLEAR, D16: bits 15 to 0 of the clear value, line 1 first
    c = make_case("clear_d16", `THB_ZCODE_CLEAR, `THB_ZFMT_D16, 1);
    c.clear = 32'h5555_1234;
    c.line = 1'b1;
    for (int w = 0; w < 128; w++) c.want[16*w+:16] = 16'h1234;
    cases.push_back(c);

    // POISON always poisons
    c = make_case("poison_d16", `THB_ZCODE_POISON, `THB_ZFMT_D16, 1);
    c.payload[511:0] = {16{32'h1234_5678}};
    c.want_poison = 1'b1;
    cases.push_back(c);

    // RAW, D32F, line 1 first
    c = make_case("raw_d32f", `THB_ZCODE_RAW, `THB_ZFMT_D32F, 4);
    c.line = 1'b1;
    for (int w = 0; w < 64; w++) c.payload[32*w+:32] = 32'ha500_0000 + 32'(w * 7);
    c.want = c.payload;
    cases.push_back(c);

    // RAW with one poisoned sector
    c = make_case("raw_poisoned", `THB_ZCODE_RAW, `THB_ZFMT_D24, 4);
    for (int w = 0; w < 64; w++) c.payload[32*w+:32] = 32'(w);
    c.poison = 8'b0010_0000;
    c.want_poison = 1'b1;
    cases.push_back(c);

    // One plane per tile, D24
    c = make_case("p1_8x8_d24", `THB_ZCODE_P1_8X8, `THB_ZFMT_D24, 1);
    c.payload[23:0] = 24'd1000;
    c.payload[43:24] = 20'd3;
    c.payload[63:44] = 20'hffffe;
    c.payload[64] = 1'b1;
    c.payload[71] = 1'b1;
    for (int y = 0; y < 8; y++)
      for (int x = 0; x < 8; x++) put_d24(c.want, x, y, plane_value(x, y));
    cases.push_back(c);

    // Same plane with line 1 first
    c.name = "p1_8x8_d24_line1";
    c.line = 1'b1;
    cases.push_back(c);

    // Same plane with a set padding bit
    c.name = "p1_8x8_d24_padding";
    c.line = 1'b0;
    c.payload[200] = 1'b1;
    c.want = '0;
    c.want_poison = 1'b1;
    cases.push_back(c);

    // A plane that steps below zero at (1,0)
    c = make_case("p1_8x8_d24_range", `THB_ZCODE_P1_8X8, `THB_ZFMT_D24, 1);
    c.payload[23:0] = 24'd0;
    c.payload[43:24] = 20'hfffff;
    c.want_poison = 1'b1;
    cases.push_back(c);

    // Reserved code
    c = make_case("reserved_9", 4'h9, `THB_ZFMT_D24, 1);
    c.payload[511:0] = {16{32'h0000_0001}};
    c.want_poison = 1'b1;
    cases.push_back(c);

    // A code the format does not have
    c = make_case("ofs16_d16", `THB_ZCODE_OFS16, `THB_ZFMT_D16, 1);
    c.want_poison = 1'b1;
    cases.push_back(c);
  endtask

  // ===========================================================================
  // Driver
  // ===========================================================================

  bit     random_gaps = 0;
  bit     random_ready = 0;
  bit     timing = 0;
  logic   drive_first;
  logic   drive_last;
  longint first_in         [$];
  longint last_in          [$];
  int     sent = 0;

  // Inputs change at the falling edge, so s_ready is settled when sampled
  task automatic send(case_t c, logic [TAG_W-1:0] tag);
    @(negedge clk);
    s_valid = 1'b0;
    while (random_gaps && ($urandom_range(0, 3) == 0)) @(negedge clk);
    s_valid     = 1'b1;
    s_code      = c.code;
    s_format    = c.fmt;
    s_clear     = c.clear;
    s_line      = c.line;
    s_tag       = tag;
    s_data      = c.payload;
    s_poison    = c.poison;
    drive_first = 1'b1;
    drive_last  = 1'b1;
    while (!s_ready) @(negedge clk);
    @(posedge clk);
    @(negedge clk);
    s_valid = 1'b0;
    sent++;
  endtask

  always @(posedge clk) begin
    if (timing && s_valid && s_ready) begin
      if (drive_first) first_in.push_back(cycle);
      if (drive_last) last_in.push_back(cycle);
    end
  end

  always @(posedge clk) begin
    m_ready <= random_ready ? ($urandom_range(0, 2) != 0) : 1'b1;
  end

  // ===========================================================================
  // Monitor
  // ===========================================================================

  int     expect_q     [$];
  int     received = 0;
  int     out_beat = 0;
  longint out_first    [$];

  always @(posedge clk) begin
    if (rst_n && m_valid && m_ready) begin
      case_t c;
      logic [1:0] want_beat;

      if (expect_q.size() == 0) $fatal(1, "output beat with no block sent");
      c = cases[expect_q[0]];
      want_beat = {c.line ^ out_beat[1], out_beat[0]};
      if (timing && out_beat == 0) out_first.push_back(cycle);

      // A poisoned block carries its poison and zero data on the last beat only
      if (m_beat !== want_beat || m_last !== (out_beat == 3) ||
          m_poison !== (c.want_poison && (out_beat == 3)) || m_tag !== TAG_W'(received) ||
          ((!c.want_poison || out_beat == 3) && m_data !== c.want[512*want_beat+:512])) begin
        $display("case %s beat %0d: got beat %0d last %0d poison %0d tag %0d", c.name, out_beat,
                 m_beat, m_last, m_poison, m_tag);
        for (int w = 0; w < 16; w++) begin
          if (m_data[32*w+:32] !== c.want[512*want_beat+32*w+:32]) begin
            $display("  word %0d got %08h want %08h", w, m_data[32*w+:32],
                     c.want[512*want_beat+32*w+:32]);
          end
        end
        $fatal(1, "mismatch in case %s", c.name);
      end

      if (out_beat == 3) begin
        void'(expect_q.pop_front());
        received++;
        out_beat <= 0;
      end else begin
        out_beat <= out_beat + 1;
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  task automatic run_all(int rounds);
    for (int n = 0; n < rounds; n++) begin
      for (int i = 0; i < cases.size(); i++) begin
        expect_q.push_back(i);
        send(cases[i], TAG_W'(sent));
      end
    end
  endtask

  task automatic drain();
    int wait_cycles = 0;
    while (expect_q.size() != 0) begin
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles > 2000) $fatal(1, "drain: %0d blocks never left", expect_q.size());
    end
  endtask

  initial begin
    s_valid  = 1'b0;
    s_code   = 4'd0;
    s_format = 2'd0;
    s_clear  = 32'd0;
    s_line   = 1'b0;
    s_tag    = '0;
    s_data   = '0;
    s_poison = '0;
    m_ready  = 1'b1;
    rst_n    = 1'b0;
    drive_first = 1'b0;
    drive_last = 1'b0;
    build_cases();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Back to back with the output always ready: latency and rate
    timing = 1;
    run_all(2);
    drain();
    timing = 0;
    for (int n = 0; n < out_first.size(); n++) begin
      automatic longint bound = last_in[n] + 9;
      if (n > 0 && out_first[n-1] + 4 > bound) bound = out_first[n-1] + 4;
      if (n < cases.size()) begin
        $display("%-20s first beat at t0+%0d, t1+%0d", cases[n].name, out_first[n] - first_in[n],
                 out_first[n] - last_in[n]);
      end
      if (out_first[n] > bound) begin
        $fatal(1, "block %0d: first beat in cycle %0d, bound %0d (in %0d to %0d)", n, out_first[n],
               bound, first_in[n], last_in[n]);
      end
    end
    for (int n = 1; n < out_first.size(); n++) begin
      if (out_first[n] - out_first[n-1] < 4) $fatal(1, "block %0d overlaps the one before", n);
    end
    $display("latency and rate: %0d blocks within bounds", out_first.size());

    // Input gaps and output back-pressure
    random_gaps  = 1;
    random_ready = 1;
    run_all(3);
    drain();

    $display("%0d blocks checked", received);
    $display("TEST PASSED");
    $finish;
  end

endmodule
