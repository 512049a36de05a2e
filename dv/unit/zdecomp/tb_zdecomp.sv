// =============================================================================
// tb_zdecomp.sv
// Depth decompressor unit testbench
// =============================================================================

`include "thb_defs.vh"

// WHOLE_VERDICT is set by the zdecomp_whole test, which wraps this one
module tb_zdecomp #(
    parameter int WHOLE_VERDICT = 0
);

  import thb_zcodec_ref_pkg::*;
  import thb_zcodec_stim_pkg::*;

  // ===========================================================================
  // Parameters and DUT
  // ===========================================================================

  localparam int TAG_W = 8;
  localparam int WATCHDOG_CYCLES = 600000;
  localparam int DRAIN_LIMIT = 4000;
  localparam int RASTER_SURFACES = 6;
  localparam int RATE_BLOCKS = 24;
  localparam int LATENCY_BLOCKS = 6;
  localparam int RESET_ROUNDS = 4;
  localparam int CORRUPT_TRIES = 8;
  localparam int CORRUPT_TARGETS = 9;
  localparam real TARGET_RATE = 0.25;
  localparam string CASE_PREFIX = (WHOLE_VERDICT != 0) ? "zdecomp_whole" : "zdecomp";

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
  logic             m_check_fail;
  logic [TAG_W-1:0] m_tag;

  thb_zdecomp #(
      .TAG_WIDTH    (TAG_W),
      .WHOLE_VERDICT(WHOLE_VERDICT)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (s_valid),
      .s_ready     (s_ready),
      .s_code      (s_code),
      .s_format    (s_format),
      .s_clear     (s_clear),
      .s_line      (s_line),
      .s_tag       (s_tag),
      .s_data      (s_data),
      .s_poison    (s_poison),
      .m_valid     (m_valid),
      .m_ready     (m_ready),
      .m_beat      (m_beat),
      .m_last      (m_last),
      .m_data      (m_data),
      .m_poison    (m_poison),
      .m_check_fail(m_check_fail),
      .m_tag       (m_tag)
  );

  // ===========================================================================
  // Clock, cycle count and watchdog
  // ===========================================================================

  longint cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES)
      $fatal(
          1,
          "watchdog: no finish after %0d cycles (owed %0d, s_valid %b s_ready %b m_valid %b)",
          cycle,
          expect_q.size(),
          s_valid,
          s_ready,
          m_valid
      );
  end

  // ===========================================================================
  // Items
  // ===========================================================================

  // One compressed block with the model's verdict
  typedef struct {
    logic [3:0]       code;
    logic [1:0]       fmt;
    logic [31:0]      clear;
    logic             line;
    logic [TAG_W-1:0] tag;
    zblock_t          payload;
    logic [7:0]       poison;
    zdec_t            want;
    zblock_t          original;
    bit               has_original;
    string            name;
  } item_t;

  item_t items[$];
  int    model_items;

  // A failure of a block whose payload sectors or code were poisoned on
  // arrival is not a check failure of its own
  function automatic bit arrived_poisoned(item_t it);
    logic [7:0] in_payload;
    in_payload = 8'((9'd1 << code_sectors(it.code, it.fmt)) - 9'd1);
    return ((it.poison & in_payload) != 8'd0) || (it.code == `THB_ZCODE_POISON);
  endfunction

  function automatic item_t make_item(logic [3:0] code, logic [1:0] fmt, logic [31:0] clear,
                                      zblock_t payload, logic [7:0] poison, string name);
    item_t it;
    it.code = code;
    it.fmt = fmt;
    it.clear = clear;
    it.line = 1'($urandom_range(0, 1));
    it.tag = TAG_W'($urandom);
    it.payload = payload;
    it.poison = poison;
    it.want = decode(code, fmt, clear, payload, poison);
    it.original = '0;
    it.has_original = 0;
    it.name = name;
    return it;
  endfunction

  // ===========================================================================
  // Scoreboard state
  // ===========================================================================

  typedef struct {
    int     index;
    longint first_in;
    longint last_in;
  } expect_t;

  expect_t expect_q          [              $];
  int      send_q            [              $];
  int      in_beat;
  int      in_fires;
  longint  in_first;
  int      out_beat;
  longint  first_valid_cycle;
  longint  first_out_cycles  [              $];
  int      errors;
  int      max_errors;
  int      case_file_count;
  int      blocks_out;
  int      poisoned_out;
  bit      check_latency;
  int      latency_fail;
  zblock_t seen_block;

  // Latency after the first (t0) and last (t1) input beat, by code and format
  int      worst_t0          [             16] [4];
  int      worst_t1          [             16] [4];
  int      worst_dense       [             16] [4];
  int      dense_blocks      [             16] [4];
  int      worst_margin      [             16] [4];
  int      latency_blocks    [             16] [4];
  int      item_count        [             16] [4];
  int      corrupt_count     [CORRUPT_TARGETS];
  real     rate              [             16] [4];
  bit      rate_done         [             16] [4];

  task automatic clear_counters();
    in_beat = 0;
    in_fires = 0;
    in_first = 0;
    out_beat = 0;
    first_valid_cycle = -1;
    errors = 0;
    case_file_count = 0;
    blocks_out = 0;
    poisoned_out = 0;
    check_latency = 0;
    latency_fail = 0;
    seen_block = '0;
    for (int c = 0; c < 16; c++) begin
      for (int f = 0; f < 4; f++) begin
        worst_t0[c][f] = 0;
        worst_t1[c][f] = 0;
        worst_dense[c][f] = 0;
        dense_blocks[c][f] = 0;
        worst_margin[c][f] = 0;
        latency_blocks[c][f] = 0;
        item_count[c][f] = 0;
        rate[c][f] = 0.0;
        rate_done[c][f] = 0;
      end
    end
    for (int t = 0; t < CORRUPT_TARGETS; t++) corrupt_count[t] = 0;
  endtask

  // ===========================================================================
  // Failure report
  // ===========================================================================

  function automatic string item_text(item_t it);
    return $sformatf(
        "# zdecomp case %s\ncode %s (%h)\nformat %s\nclear %08h\nline %0d\ntag %02h\npoison %02h\npayload\n%sexpected poison %0d items %b\nexpected block\n%s",
        it.name,
        code_name(
            it.code
        ),
        it.code,
        format_name(
            it.fmt
        ),
        it.clear,
        it.line,
        it.tag,
        it.poison,
        block_hex(
            it.payload
        ),
        it.want.fail,
        it.want.items,
        block_hex(
            it.want.block
        )
    );
  endfunction

  task automatic report_failure(item_t it, string what, zblock_t seen, logic seen_poison);
    string text;
    string path;
    int fd;
    text = {
      item_text(it),
      $sformatf(
          "seen poison %0d\nseen block, beats so far\n%sproblem %s\n",
          seen_poison,
          block_hex(
              seen
          ),
          what
      )
    };
    $display("MISMATCH at cycle %0d\n%s", cycle, text);
    if (case_file_count == 0) void'($system("mkdir -p build/zcodec/cases"));
    path = $sformatf("build/zcodec/cases/%s_%0d.txt", CASE_PREFIX, case_file_count);
    fd   = $fopen(path, "w");
    if (fd != 0) begin
      $fwrite(fd, "%s", text);
      $fclose(fd);
      $display("case written to %s", path);
    end
    case_file_count++;
    errors++;
    if (errors >= max_errors) $fatal(1, "zdecomp: %0d mismatches", errors);
  endtask

  // ===========================================================================
  // Input monitor
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      in_beat <= 0;
    end else if (s_valid && s_ready) begin
      item_t   it;
      expect_t e;
      int      beats;
      if (send_q.size() == 0)
        $fatal(1, "zdecomp: input beat accepted with no block driven at cycle %0d", cycle);
      it = items[send_q[0]];
      beats = 1;
      in_fires <= in_fires + 1;
      if (in_beat == 0) in_first <= cycle;
      if (in_beat == beats - 1) begin
        e.index = send_q.pop_front();
        e.first_in = (in_beat == 0) ? cycle : in_first;
        e.last_in = cycle;
        expect_q.push_back(e);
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
    if (!rst_n) begin
      out_beat <= 0;
      first_valid_cycle <= -1;
      seen_block <= '0;
    end else begin
      if (m_valid && out_beat == 0 && first_valid_cycle < 0) first_valid_cycle <= cycle;
      if (m_valid && m_ready) begin
        expect_t e;
        item_t   it;
        int      want_beat;
        string   what;
        zblock_t seen;
        longint  t_first;
        longint  limit;
        int      code;
        int      fmt;
        bit      verdict_beat;

        if (expect_q.size() == 0)
          $fatal(1, "zdecomp: output beat with no block sent at cycle %0d", cycle);
        e = expect_q[0];
        it = items[e.index];
        what = "";
        seen = seen_block;
        t_first = (first_valid_cycle < 0) ? cycle : first_valid_cycle;

        // Beat order, data and poison. The beats that carry the verdict (the
        // fourth, or all four with WHOLE_VERDICT) must be poisoned and zero
        // exactly when the model fails the block.
        want_beat = it.line ? (out_beat + 2) % 4 : out_beat;
        verdict_beat = (WHOLE_VERDICT != 0) || (out_beat == 3);
        seen[512*want_beat+:512] = m_data;
        if (m_beat !== 2'(want_beat)) what = $sformatf("beat %0d, expected %0d", m_beat, want_beat);
        else if (m_last !== (out_beat == 3)) what = "m_last";
        else if (m_poison !== (it.want.fail && verdict_beat))
          what = $sformatf("poison on output beat %0d", out_beat);
        else if (m_check_fail !== (it.want.fail && !arrived_poisoned(it) && (out_beat == 3)))
          what = "check fail";
        else if ((!it.want.fail || verdict_beat) && (m_data !== beat_of(it.want.block, want_beat)))
          what = $sformatf("data of beat %0d", want_beat);
        else if (m_tag !== it.tag) what = "tag";
        else if (it.has_original && m_data !== beat_of(it.original, want_beat))
          what = $sformatf("beat %0d differs from the original block", want_beat);

        // Latency of the first beat, then consecutive beats
        if (out_beat == 0) begin
          first_out_cycles.push_back(cycle);
          if (check_latency) begin
            code  = int'(it.code);
            fmt   = int'(it.fmt);
            limit = e.last_in + 9;
            if (latency_blocks[code][fmt] == 0 || int'(t_first - e.first_in) > worst_t0[code][fmt])
              worst_t0[code][fmt] = int'(t_first - e.first_in);
            if (latency_blocks[code][fmt] == 0 || int'(t_first - e.last_in) > worst_t1[code][fmt])
              worst_t1[code][fmt] = int'(t_first - e.last_in);
            if (e.last_in == e.first_in) begin
              if (dense_blocks[code][fmt] == 0 || int'(t_first - e.first_in) > worst_dense[code][fmt])
                worst_dense[code][fmt] = int'(t_first - e.first_in);
              dense_blocks[code][fmt]++;
            end
            if (latency_blocks[code][fmt] == 0 || int'(t_first - limit) > worst_margin[code][fmt])
              worst_margin[code][fmt] = int'(t_first - limit);
            latency_blocks[code][fmt]++;
            if (t_first > limit) begin
              latency_fail++;
              $display("zdecomp: %s %s first beat at t1+%0d, limit t1+9", code_name(it.code),
                       format_name(it.fmt), t_first - e.last_in);
            end
            if (t_first != cycle) what = "first beat not taken with m_ready high";
          end
        end else if (check_latency && first_out_cycles[$] + out_beat != cycle) begin
          what = "beats not on consecutive cycles";
        end
        if (what != "") report_failure(it, what, seen, m_poison);

        seen_block <= (out_beat == 3) ? '0 : seen;
        if (out_beat == 3) begin
          void'(expect_q.pop_front());
          blocks_out++;
          if (it.want.fail) poisoned_out++;
          out_beat <= 0;
          first_valid_cycle <= -1;
        end else begin
          out_beat <= out_beat + 1;
        end
      end
    end
  end

  // ===========================================================================
  // Held outputs and reset
  // ===========================================================================

  logic             held_valid;
  logic [      1:0] held_beat;
  logic             held_last;
  logic [    511:0] held_data;
  logic             held_poison;
  logic [TAG_W-1:0] held_tag;
  logic             reset_applied;
  int               first_cycle_beats;
  int               first_cycle_accepts;

  always @(posedge clk) begin
    if (rst_n && held_valid) begin
      if (m_valid !== 1'b1 || m_beat !== held_beat || m_last !== held_last ||
          m_data !== held_data || m_poison !== held_poison || m_tag !== held_tag)
        $fatal(1, "zdecomp: output changed while m_ready was low at cycle %0d", cycle);
    end
    held_valid <= rst_n && m_valid && !m_ready;
    held_beat <= m_beat;
    held_last <= m_last;
    held_data <= m_data;
    held_poison <= m_poison;
    held_tag <= m_tag;

    if (!rst_n && reset_applied) begin
      if (s_ready !== 1'b0) $fatal(1, "zdecomp: s_ready high during reset at cycle %0d", cycle);
      if (m_valid !== 1'b0) $fatal(1, "zdecomp: m_valid high during reset at cycle %0d", cycle);
    end
    if (rst_n && reset_applied && s_valid) begin
      first_cycle_beats++;
      if (s_ready) first_cycle_accepts++;
    end
    reset_applied <= !rst_n;
  end

  // ===========================================================================
  // Drivers
  // ===========================================================================

  int gap_percent;
  int ready_percent;
  bit abort_send;

  always @(negedge clk) begin
    if (ready_percent >= 100) m_ready <= 1'b1;
    else m_ready <= ($urandom_range(0, 99) < ready_percent);
  end

  // Sectors past the payload carry noise
  task automatic send_item(int index);
    item_t it;
    int k;
    int accepted;
    zblock_t noise;
    logic [7:0] noise_poison;
    it = items[index];
    k = code_sectors(it.code, it.fmt);
    noise_poison = 8'($urandom);
    for (int i = 0; i < 64; i++) noise[32*i+:32] = $urandom;
    send_q.push_back(index);
    while (gap_percent > 0 && $urandom_range(0, 99) < gap_percent) begin
      s_valid = 1'b0;
      s_data  = {64{$urandom}};
      @(negedge clk);
      if (abort_send) return;
    end
    s_valid = 1'b1;
    for (int s = 0; s < 8; s++) begin
      if (s < k) begin
        s_data[256*s+:256] = it.payload[256*s+:256];
        s_poison[s] = it.poison[s];
      end else begin
        s_data[256*s+:256] = noise[256*s+:256];
        s_poison[s] = noise_poison[s];
      end
    end
    s_code   = it.code;
    s_format = it.fmt;
    s_clear  = it.clear;
    s_line   = it.line;
    s_tag    = it.tag;
    accepted = in_fires;
    do begin
      @(negedge clk);
      if (abort_send) return;
    end while (in_fires == accepted);
    s_valid = 1'b0;
  endtask

  task automatic idle_inputs();
    s_valid  = 1'b0;
    s_code   = '0;
    s_format = '0;
    s_clear  = '0;
    s_line   = '0;
    s_tag    = '0;
    s_data   = '0;
    s_poison = '0;
  endtask

  task automatic wait_drain();
    int waited;
    waited = 0;
    while (expect_q.size() != 0 || send_q.size() != 0) begin
      @(negedge clk);
      waited++;
      if (waited > DRAIN_LIMIT)
        $fatal(1, "zdecomp: %0d blocks still owed after %0d cycles", expect_q.size(), waited);
    end
    repeat (4) @(negedge clk);
  endtask

  // ===========================================================================
  // Item lists
  // ===========================================================================

  // Model payloads first, checked by the model's own round trip
  task automatic build_model_items();
    zenc_t e;
    zdec_t back;
    item_t it;
    foreach (cases[i]) begin
      e = encode(cases[i].block, cases[i].fmt, cases[i].clear, cases[i].poison);
      back = decode(e.code, cases[i].fmt, cases[i].clear, e.payload, e.poison);
      if (cases[i].poison == 0 && (back.fail || back.block !== cases[i].block))
        $fatal(
            1,
            "model round trip fails for %s %s, code %s items %b",
            cases[i].name,
            format_name(
                cases[i].fmt
            ),
            code_name(
                e.code
            ),
            back.items
        );
      if (cases[i].poison != 0 && !back.fail)
        $fatal(1, "model decodes a poisoned block %s", cases[i].name);
      it = make_item(e.code, cases[i].fmt, cases[i].clear, e.payload, e.poison, cases[i].name);
      it.original = cases[i].block;
      it.has_original = cases[i].poison == 0;
      items.push_back(it);
      item_count[e.code][cases[i].fmt]++;
    end
    model_items = items.size();
  endtask

  // Targets 1 to 6 must fail their own check item alone, target 0 must not fail
  task automatic build_corrupt_items();
    zenc_t e;
    zbad_t bad;
    item_t it;
    int hits;
    bit keep;
    foreach (cases[i]) begin
      if (cases[i].poison != 0 || i % 2 != 0) continue;
      e = encode(cases[i].block, cases[i].fmt, cases[i].clear, 8'h00);
      for (int target = 0; target < CORRUPT_TARGETS; target++) begin
        hits = 0;
        for (int t = 0; t < CORRUPT_TRIES && hits == 0; t++) begin
          if (!corrupt(e, cases[i].fmt, cases[i].clear, target, bad)) continue;
          it = make_item(
              bad.code,
              bad.fmt,
              bad.clear,
              bad.payload,
              bad.poison,
              $sformatf(
                  "%s, %s", cases[i].name, bad.name)
          );
          if (target == 0 && it.want.fail)
            $fatal(1, "model poisons a change outside the payload of %s", cases[i].name);
          keep = (target >= 1 && target <= 6) ? it.want.items == 7'(1 << target) : 1'b1;
          if (!keep) continue;
          if (target == 0) begin
            it.original = cases[i].block;
            it.has_original = 1;
          end
          items.push_back(it);
          corrupt_count[target]++;
          hits++;
        end
      end
    end
  endtask

  // Invalid codes and POISON under every format
  task automatic build_invalid_items();
    zblock_t noise;
    for (int fmt = 0; fmt < 4; fmt++) begin
      for (int code = 0; code < 16; code++) begin
        if (code_valid(4'(code), 2'(fmt)) && code != 15) continue;
        for (int i = 0; i < 64; i++) noise[32*i+:32] = $urandom;
        items.push_back(make_item(
                        4'(code),
                        2'(fmt),
                        $urandom,
                        noise,
                        8'($urandom),
                        $sformatf(
                            "code %0h format %0d", code, fmt)
                        ));
        item_count[code][fmt]++;
      end
    end
  endtask

  // Every valid code of every format needs a model payload
  function automatic int missing_pairs();
    int missing;
    missing = 0;
    for (int fmt = 0; fmt < 4; fmt++)
    for (int code = 0; code < 15; code++)
    if (code_valid(4'(code), 2'(fmt)) && item_count[code][fmt] == 0) begin
      $display("zdecomp: no model payload for %s %s", code_name(4'(code)), format_name(2'(fmt)));
      missing++;
    end
    return missing;
  endfunction

  // ===========================================================================
  // Phases
  // ===========================================================================

  task automatic run_list(int first, int last);
    gap_percent   = 0;
    ready_percent = 100;
    for (int i = first; i < last; i++) send_item(i);
    idle_inputs();
    wait_drain();
  endtask

  task automatic run_random();
    int order[$];
    for (int i = 0; i < items.size(); i++) order.push_back(i);
    order.shuffle();
    for (int i = 0; i < order.size(); i++) begin
      if (i % 64 == 0) begin
        gap_percent   = $urandom_range(0, 2) * 20;
        ready_percent = 30 + $urandom_range(0, 7) * 10;
      end
      send_item(order[i]);
    end
    idle_inputs();
    ready_percent = 100;
    gap_percent   = 0;
    wait_drain();
  endtask

  // Each block alone, half of them with gaps between input beats
  task automatic run_latency();
    int code;
    int fmt;
    check_latency = 1;
    ready_percent = 100;
    for (int i = 0; i < items.size(); i++) begin
      code = int'(items[i].code);
      fmt  = int'(items[i].fmt);
      if (latency_blocks[code][fmt] >= LATENCY_BLOCKS) continue;
      gap_percent = (latency_blocks[code][fmt] % 2) * 40;
      send_item(i);
      idle_inputs();
      wait_drain();
    end
    gap_percent   = 0;
    check_latency = 0;
  endtask

  // Back-to-back blocks of one code and format, output always ready
  task automatic run_rates();
    int picks [$];
    int first;
    gap_percent   = 0;
    ready_percent = 100;
    for (int code = 0; code < 16; code++) begin
      for (int fmt = 0; fmt < 4; fmt++) begin
        picks.delete();
        foreach (items[i])
        if (items[i].code == code && items[i].fmt == fmt &&
            (i < model_items || code == 15 || !code_valid(
                4'(code), 2'(fmt)
            )))
          picks.push_back(i);
        if (picks.size() == 0) continue;
        while (picks.size() < RATE_BLOCKS)
        picks.push_back(picks[$urandom_range(0, picks.size()-1)]);
        first = first_out_cycles.size();
        for (int i = 0; i < RATE_BLOCKS; i++) send_item(picks[i]);
        idle_inputs();
        wait_drain();
        rate[code][fmt] = real'(RATE_BLOCKS - 1) /
            real'(first_out_cycles[first+RATE_BLOCKS-1] - first_out_cycles[first]);
        rate_done[code][fmt] = 1;
      end
    end
  endtask

  // Reset with blocks in flight, then a block in the first cycle after it
  task automatic run_reset_rounds();
    int delay;
    for (int r = 0; r < RESET_ROUNDS; r++) begin
      delay = 5 + $urandom_range(0, 40);
      gap_percent = (r % 2) * 30;
      ready_percent = (r < 2) ? 100 : 50;
      fork
        begin
          for (int i = 0; i < 40; i++) begin
            send_item($urandom_range(0, items.size() - 1));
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
      send_q.delete();

      rst_n = 1'b1;
      ready_percent = 100;
      gap_percent = 0;
      send_item($urandom_range(0, items.size() - 1));
      send_item($urandom_range(0, items.size() - 1));
      idle_inputs();
      wait_drain();
    end
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================

  initial begin
    string line;
    bit    pass_pair;

    clear_counters();
    if (!$value$plusargs("max_errors=%d", max_errors)) max_errors = 1;
    held_valid = 0;
    reset_applied = 0;
    first_cycle_beats = 0;
    first_cycle_accepts = 0;
    gap_percent = 0;
    ready_percent = 100;
    abort_send = 0;
    rst_n = 1'b0;
    idle_inputs();
    m_ready = 1'b1;

    build_directed();
    build_raster(RASTER_SURFACES);
    build_model_items();
    build_corrupt_items();
    build_invalid_items();
    if (missing_pairs() != 0) $fatal(1, "zdecomp: a code and format has no model payload");
    $display("zdecomp: WHOLE_VERDICT %0d, %0d model payloads, %0d corrupted or invalid",
             WHOLE_VERDICT, model_items, items.size() - model_items);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    run_list(0, items.size());
    $display("zdecomp: every item back to back done at cycle %0d", cycle);
    run_latency();
    $display("zdecomp: latency done at cycle %0d", cycle);
    run_rates();
    $display("zdecomp: rates done at cycle %0d", cycle);
    run_random();
    $display("zdecomp: random gaps and back-pressure done at cycle %0d", cycle);
    run_reset_rounds();
    $display("zdecomp: reset rounds done at cycle %0d, first-cycle beats accepted %0d of %0d",
             cycle, first_cycle_accepts, first_cycle_beats);

    // Results
    $display("");
    $display("Decompressor results (first output beat after the first (t0) and last (t1) beat)");
    $display("  %-7s %-5s %-7s %-7s %-7s %-7s %-7s %-13s %-7s", "code", "fmt", "blocks", "t0 b2b",
             "t0 max", "t1 max", "margin", "blocks/cycle", "target");
    for (int code = 0; code < 16; code++)
    for (int fmt = 0; fmt < 4; fmt++)
    if (latency_blocks[code][fmt] != 0 || rate_done[code][fmt]) begin
      pass_pair = worst_margin[code][fmt] <= 0 && rate[code][fmt] >= TARGET_RATE;
      $display("  %-7s %-5s %-7d %-7d %-7d %-7d %-7d %-13.4f %-7.4f %s", code_name(4'(code)),
               format_name(2'(fmt)), latency_blocks[code][fmt], worst_dense[code][fmt],
               worst_t0[code][fmt], worst_t1[code][fmt], worst_margin[code][fmt], rate[code][fmt],
               TARGET_RATE, pass_pair ? "met" : "MISSED");
    end
    line = "";
    for (int t = 0; t < CORRUPT_TARGETS; t++)
    line = {line, $sformatf(" %0d:%0d", t, corrupt_count[t])};
    $display("  corrupted payloads by target (0 outside, 1-6 item, 7 random, 8 rare partition):%s",
             line);
    $display("  blocks out %0d, poisoned %0d", blocks_out, poisoned_out);

    for (int t = 0; t <= 6; t++)
    if (corrupt_count[t] == 0) $fatal(1, "zdecomp: no corrupted payload for target %0d", t);
    if (errors != 0) $fatal(1, "zdecomp: %0d mismatches", errors);
    if (latency_fail != 0)
      $fatal(1, "zdecomp: %0d blocks later than t1+9", latency_fail);
    for (int code = 0; code < 16; code++)
    for (int fmt = 0; fmt < 4; fmt++)
    if (rate_done[code][fmt] && rate[code][fmt] < TARGET_RATE)
      $fatal(
          1,
          "zdecomp: %s %s rate %.4f below one block every four cycles",
          code_name(
              4'(code)
          ),
          format_name(
              2'(fmt)
          ),
          rate[code][fmt]
      );
    $display("TEST PASSED");
    $finish;
  end

endmodule
