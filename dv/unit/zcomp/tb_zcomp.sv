// =============================================================================
// tb_zcomp.sv
// Depth compressor unit testbench
// =============================================================================

`include "thb_defs.vh"

module tb_zcomp;

  import thb_zcodec_ref_pkg::*;
  import thb_zcodec_stim_pkg::*;

  // ===========================================================================
  // Parameters and DUT
  // ===========================================================================

  localparam int TAG_W = 8;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int DRAIN_LIMIT = 4000;
  localparam int RASTER_SURFACES = 9;
  localparam int RATE_BLOCKS = 96;
  localparam int RESET_ROUNDS = 4;
  localparam real TARGET_RATE = 0.25;

  logic             clk;
  logic             rst_n;
  logic             s_valid;
  logic             s_ready;
  logic [    511:0] s_data;
  logic [      1:0] s_poison;
  logic [      1:0] s_format;
  logic [     31:0] s_clear;
  logic [TAG_W-1:0] s_tag;
  logic             m_valid;
  logic             m_ready;
  logic [      3:0] m_code;
  logic [      3:0] m_sectors;
  logic [      1:0] m_beat;
  logic             m_last;
  logic [    511:0] m_data;
  logic [      1:0] m_poison;
  logic [TAG_W-1:0] m_tag;

  thb_zcomp #(
      .TAG_WIDTH(TAG_W)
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
  // Clock, cycle count and watchdog
  // ===========================================================================

  longint cycle = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int trace_cycles = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle < trace_cycles)
      $display(
          "cycle %0d rst_n %b s %b%b beat %0d fires %0d m %b%b code %h k %0d beat %0d last %b",
          cycle,
          rst_n,
          s_valid,
          s_ready,
          in_beat,
          in_fires,
          m_valid,
          m_ready,
          m_code,
          m_sectors,
          m_beat,
          m_last
      );
    if (cycle > WATCHDOG_CYCLES)
      $fatal(
          1,
          "watchdog: no finish after %0d cycles (in %0d out %0d owed %0d, s_valid %b s_ready %b m_valid %b m_ready %b)",
          cycle,
          blocks_in,
          blocks_out,
          expect_q.size(),
          s_valid,
          s_ready,
          m_valid,
          m_ready
      );
  end

  // ===========================================================================
  // Scoreboard state
  // ===========================================================================

  typedef struct {
    zenc_t            enc;
    int               case_index;
    logic [TAG_W-1:0] tag;
    longint           last_in_cycle;
  } expect_t;

  expect_t             expect_q                [         $];
  int                  send_index_q            [         $];

  // Input block being assembled
  zblock_t             in_block;
  logic    [      7:0] in_poison;
  logic    [      1:0] in_format;
  logic    [     31:0] in_clear;
  logic    [TAG_W-1:0] in_tag;
  int                  in_beat = 0;
  int                  in_fires = 0;
  int                  in_case_q               [         $];

  // Output block being checked
  int                  out_beat = 0;
  longint              out_first_cycle;
  longint              first_out_cycles        [         $];
  int                  latency_seen            [         $];

  // Hold check
  logic                held_valid = 0;
  logic    [      3:0] held_code;
  logic    [      3:0] held_sectors;
  logic    [      1:0] held_beat;
  logic                held_last;
  logic    [    511:0] held_data;
  logic    [      1:0] held_poison;
  logic    [TAG_W-1:0] held_tag;

  int                  blocks_in = 0;
  int                  blocks_out = 0;
  int                  errors = 0;
  int                  max_errors = 1;
  int                  case_file_count = 0;
  bit                  measure_latency = 0;
  bit                  ready_stall_seen = 0;
  bit                  reset_seen = 0;
  int                  first_cycle_accepts = 0;
  int                  first_cycle_beats = 0;
  int                  code_count              [         3] [16];
  int                  kind_count              [KIND_COUNT];
  int                  rate_stalls = 0;
  bit                  rate_phase = 0;

  // ===========================================================================
  // Failure report
  // ===========================================================================

  task automatic report_failure(expect_t e, string what, logic [3:0] code, logic [3:0] sectors,
                                zblock_t payload, logic [7:0] poison);
    zcase_t c = cases[e.case_index];
    int fd;
    string path;
    string text;
    text = $sformatf(
        "# zcomp case %s (%s)\nformat %s\nclear %08h\npoison %02h\nblock\n%sexpected code %s k %0d poison %02h\nexpected payload\n%sseen code %s k %0d poison %02h\nseen payload\n%sproblem %s\n",
        c.name,
        kind_name(
            c.kind
        ),
        format_name(
            c.fmt
        ),
        c.clear,
        c.poison,
        block_hex(
            c.block
        ),
        code_name(
            e.enc.code
        ),
        e.enc.sectors,
        e.enc.poison,
        block_hex(
            e.enc.payload
        ),
        code_name(
            code
        ),
        sectors,
        poison,
        block_hex(
            payload
        ),
        what
    );
    $display("MISMATCH at cycle %0d\n%s", cycle, text);
    path = $sformatf("build/zcodec/cases/zcomp_%0d.txt", case_file_count);
    fd   = $fopen(path, "w");
    if (fd != 0) begin
      $fwrite(fd, "%s", text);
      $fclose(fd);
      $display("case written to %s", path);
    end
    case_file_count++;
    errors++;
    if (errors >= max_errors) $fatal(1, "zcomp: %0d mismatches", errors);
  endtask

  // ===========================================================================
  // Input monitor
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      in_beat <= 0;
    end else if (s_valid && s_ready) begin
      expect_t e;
      zblock_t blk;
      logic [7:0] poison;
      blk = in_block;
      poison = in_poison;
      in_fires <= in_fires + 1;
      blk[512*in_beat+:512] = s_data;
      poison[2*in_beat+:2]  = s_poison;
      if (in_beat == 0) begin
        in_format <= s_format;
        in_clear  <= s_clear;
        in_tag    <= s_tag;
      end
      in_block  <= blk;
      in_poison <= poison;
      if (in_beat == 3) begin
        e.case_index = in_case_q.pop_front();
        e.enc = encode(blk, cases[e.case_index].fmt, cases[e.case_index].clear, poison);
        e.tag = in_tag;
        e.last_in_cycle = cycle;
        expect_q.push_back(e);
        blocks_in++;
        in_beat <= 0;
      end else begin
        in_beat <= in_beat + 1;
      end
    end
  end

  // ===========================================================================
  // Output monitor
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n && held_valid) begin
      if (m_valid !== 1'b1 || m_code !== held_code || m_sectors !== held_sectors ||
          m_beat !== held_beat || m_last !== held_last || m_data !== held_data ||
          m_poison !== held_poison || m_tag !== held_tag)
        $fatal(1, "zcomp: output changed while m_ready was low at cycle %0d", cycle);
    end
    held_valid <= rst_n && m_valid && !m_ready;
    held_code <= m_code;
    held_sectors <= m_sectors;
    held_beat <= m_beat;
    held_last <= m_last;
    held_data <= m_data;
    held_poison <= m_poison;
    held_tag <= m_tag;

    if (!rst_n) begin
      out_beat <= 0;
    end else if (m_valid && m_ready) begin
      expect_t e;
      int beats;
      string what;
      zblock_t seen;
      if (expect_q.size() == 0)
        $fatal(1, "zcomp: output beat with no block sent at cycle %0d", cycle);
      e = expect_q[0];
      beats = payload_beats(int'(e.enc.sectors));
      what = "";
      if (m_code !== e.enc.code) what = "code";
      else if (m_sectors !== e.enc.sectors) what = "sector count";
      else if (m_beat !== 2'(out_beat))
        what = $sformatf("beat index %0d, expected %0d", m_beat, out_beat);
      else if (m_last !== (out_beat == beats - 1)) what = "m_last";
      else if (m_data !== beat_of(e.enc.payload, out_beat))
        what = $sformatf("payload beat %0d", out_beat);
      else if (m_poison !== e.enc.poison[2*out_beat+:2])
        what = $sformatf("poison of beat %0d", out_beat);
      else if (m_tag !== e.tag) what = "tag";
      if (what != "") begin
        seen = '0;
        seen[512*out_beat+:512] = m_data;
        report_failure(e, what, m_code, m_sectors, seen, {6'h0, m_poison} << (2 * out_beat));
      end
      if (out_beat == 0) begin
        first_out_cycles.push_back(cycle);
        if (measure_latency) latency_seen.push_back(int'(cycle - e.last_in_cycle));
      end
      if (out_beat == beats - 1 || what != "") begin
        void'(expect_q.pop_front());
        blocks_out++;
        if (cases[e.case_index].fmt != 2'd3) code_count[cases[e.case_index].fmt][e.enc.code]++;
        kind_count[cases[e.case_index].kind]++;
        out_beat <= 0;
      end else begin
        out_beat <= out_beat + 1;
      end
    end
  end

  // ===========================================================================
  // Reset behaviour
  // ===========================================================================

  logic reset_applied = 0;

  always @(posedge clk) begin
    if (!rst_n && reset_applied) begin
      if (s_ready !== 1'b0) $fatal(1, "zcomp: s_ready high during reset at cycle %0d", cycle);
      if (m_valid !== 1'b0) $fatal(1, "zcomp: m_valid high during reset at cycle %0d", cycle);
    end
    if (rst_n && reset_applied && s_valid) begin
      first_cycle_beats++;
      if (s_ready) first_cycle_accepts++;
    end
    reset_applied <= !rst_n;
    if (rate_phase && s_valid && !s_ready) rate_stalls++;
  end

  // ===========================================================================
  // Drivers
  // ===========================================================================

  int gap_percent = 0;
  int ready_percent = 100;
  bit abort_send = 0;

  always @(negedge clk) begin
    if (ready_percent >= 100) m_ready <= 1'b1;
    else m_ready <= ($urandom_range(0, 99) < ready_percent);
  end

  // One block of four beats; the first-beat fields are noise on beats 1 to 3
  task automatic send_block(int index);
    zcase_t c = cases[index];
    logic [TAG_W-1:0] tag = TAG_W'($urandom);
    int accepted;
    in_case_q.push_back(index);
    for (int b = 0; b < 4; b++) begin
      while (gap_percent > 0 && $urandom_range(
          0, 99
      ) < gap_percent) begin
        s_valid = 1'b0;
        s_data  = {16{$urandom}};
        @(negedge clk);
        if (abort_send) return;
      end
      s_valid  = 1'b1;
      s_data   = beat_of(c.block, b);
      s_poison = c.poison[2*b+:2];
      s_format = (b == 0) ? c.fmt : 2'($urandom);
      s_clear  = (b == 0) ? c.clear : $urandom;
      s_tag    = (b == 0) ? tag : TAG_W'($urandom);
      accepted = in_fires;
      do begin
        @(negedge clk);
        if (abort_send) return;
      end while (in_fires == accepted);
      s_valid = 1'b0;
    end
  endtask

  task automatic idle_inputs();
    s_valid  = 1'b0;
    s_data   = '0;
    s_poison = '0;
    s_format = '0;
    s_clear  = '0;
    s_tag    = '0;
  endtask

  task automatic wait_drain();
    int waited = 0;
    while (expect_q.size() != 0 || in_beat != 0) begin
      @(negedge clk);
      waited++;
      if (waited > DRAIN_LIMIT)
        $fatal(
            1,
            "zcomp: %0d blocks still owed after %0d cycles (in %0d out %0d, input beat %0d)",
            expect_q.size(),
            waited,
            blocks_in,
            blocks_out,
            in_beat
        );
    end
    repeat (4) @(negedge clk);
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ===========================================================================
  // Phases
  // ===========================================================================

  int directed_end;

  task automatic run_directed();
    gap_percent = 0;
    ready_percent = 100;
    measure_latency = 1;
    for (int i = 0; i < directed_end; i++) send_block(i);
    idle_inputs();
    wait_drain();
    measure_latency = 0;
  endtask

  task automatic run_random_traffic();
    int order[$];
    for (int i = 0; i < cases.size(); i++) order.push_back(i);
    order.shuffle();
    for (int i = 0; i < order.size(); i++) begin
      if (i % 64 == 0) begin
        gap_percent   = $urandom_range(0, 2) * 20;
        ready_percent = 30 + $urandom_range(0, 7) * 10;
      end
      send_block(order[i]);
    end
    idle_inputs();
    ready_percent = 100;
    wait_drain();
  endtask

  // Back-to-back raster blocks of one format with the output always ready
  task automatic run_rate(logic [1:0] fmt, output real rate);
    int picks [$];
    int first;
    foreach (cases[i]) if (cases[i].fmt == fmt && cases[i].kind == KIND_RASTER) picks.push_back(i);
    picks.shuffle();
    while (picks.size() < RATE_BLOCKS) picks.push_back(picks[$urandom_range(0, picks.size()-1)]);
    gap_percent   = 0;
    ready_percent = 100;
    repeat (4) @(negedge clk);
    first = first_out_cycles.size();
    rate_phase = 1;
    measure_latency = 1;
    for (int i = 0; i < RATE_BLOCKS; i++) send_block(picks[i]);
    idle_inputs();
    rate_phase = 0;
    wait_drain();
    measure_latency = 0;
    rate = real'(RATE_BLOCKS - 1) /
        real'(first_out_cycles[first+RATE_BLOCKS-1] - first_out_cycles[first]);
  endtask

  // Reset while blocks are in flight, then a block on the first cycle after it
  task automatic run_reset_rounds();
    for (int r = 0; r < RESET_ROUNDS; r++) begin
      int delay = 5 + $urandom_range(0, 40);
      gap_percent   = (r % 2) * 30;
      ready_percent = (r < 2) ? 100 : 50;
      fork
        begin
          for (int i = 0; i < 40; i++) begin
            send_block($urandom_range(0, cases.size() - 1));
            if (abort_send) break;
          end
        end
        begin
          repeat (delay) @(negedge clk);
          abort_send = 1;
          rst_n = 1'b0;
        end
      join
      @(negedge clk);
      idle_inputs();
      abort_send = 0;
      repeat (2 + $urandom_range(0, 4)) @(negedge clk);
      expect_q.delete();
      in_case_q.delete();

      // The first cycle after reset carries a beat
      rst_n = 1'b1;
      ready_percent = 100;
      gap_percent = 0;
      send_block($urandom_range(0, cases.size() - 1));
      send_block($urandom_range(0, cases.size() - 1));
      idle_inputs();
      wait_drain();
    end
    reset_seen = 1;
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================

  initial begin
    real rate[3];
    string line;
    int problems;
    string problem;
    int latency_min, latency_max;

    foreach (code_count[f, c]) code_count[f][c] = 0;
    foreach (kind_count[k]) kind_count[k] = 0;
    if (!$value$plusargs("max_errors=%d", max_errors)) max_errors = 1;
    if (!$value$plusargs("trace_cycles=%d", trace_cycles)) trace_cycles = 0;
    rst_n = 1'b0;
    idle_inputs();
    m_ready = 1'b1;

    build_directed();
    directed_end = cases.size();
    build_raster(RASTER_SURFACES);
    problems = 0;
    foreach (cases[i]) begin
      problem = case_problem(cases[i]);
      if (problem != "") begin
        $display("case %0d %s %s: %s", i, cases[i].name, format_name(cases[i].fmt), problem);
        problems++;
      end
    end
    if (problems != 0) $fatal(1, "zcomp: %0d generated cases miss their purpose", problems);
    $display("zcomp: %0d directed and %0d raster blocks", directed_end,
             cases.size() - directed_end);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    run_directed();
    $display("zcomp: directed blocks done at cycle %0d", cycle);
    run_random_traffic();
    $display("zcomp: random gaps and back-pressure done at cycle %0d", cycle);
    for (int f = 0; f < 3; f++) run_rate(2'(f), rate[f]);
    run_reset_rounds();
    $display("zcomp: reset rounds done at cycle %0d, first-cycle beats accepted %0d of %0d", cycle,
             first_cycle_accepts, first_cycle_beats);

    // Fixed latency from the last input beat
    latency_min = latency_seen[0];
    latency_max = latency_seen[0];
    foreach (latency_seen[i]) begin
      if (latency_seen[i] < latency_min) latency_min = latency_seen[i];
      if (latency_seen[i] > latency_max) latency_max = latency_seen[i];
    end

    $display("");
    $display("Compressor results");
    $display("  %-6s %-13s %-13s %s", "format", "blocks/cycle", "target", "input stalls");
    for (int f = 0; f < 3; f++)
    $display(
        "  %-6s %-13.4f %-13.4f %s",
        format_name(
            2'(f)
        ),
        rate[f],
        TARGET_RATE,
        (rate[f] >= TARGET_RATE) ? "met" : "MISSED"
    );
    $display("  latency last input beat to first output beat: %0d to %0d cycles over %0d blocks",
             latency_min, latency_max, latency_seen.size());
    for (int f = 0; f < 3; f++) begin
      line = "";
      for (int c = 0; c < 16; c++)
      if (code_count[f][c] != 0)
        line = {line, $sformatf(" %s %0d", code_name(4'(c)), code_count[f][c])};
      $display("  codes %-5s%s", format_name(2'(f)), line);
    end
    line = "";
    for (int k = 0; k < KIND_COUNT; k++)
    line = {line, $sformatf(" %s %0d", kind_name(kind_t'(k)), kind_count[k])};
    $display("  cases%s", line);

    if (errors != 0) $fatal(1, "zcomp: %0d mismatches", errors);
    if (latency_min != latency_max)
      $fatal(1, "zcomp: latency not fixed, %0d to %0d cycles", latency_min, latency_max);
    for (int f = 0; f < 3; f++)
    if (rate[f] < TARGET_RATE)
      $fatal(
          1, "zcomp: %s rate %.4f below one block every four cycles", format_name(2'(f)), rate[f]
      );
    if (rate_stalls != 0)
      $fatal(1, "zcomp: s_ready fell %0d times with back-to-back input", rate_stalls);
    $display("TEST PASSED");
    $finish;
  end

endmodule
