// =============================================================================
// tb_zcodec_rt.sv
// Depth compressor to decompressor round trip
// =============================================================================

`include "thb_defs.vh"

module tb_zcodec_rt;

  import thb_zcodec_ref_pkg::*;
  import thb_zraster_pkg::*;

  // ===========================================================================
  // Parameters and DUTs
  // ===========================================================================

  localparam int TAG_W = 8;
  localparam int TAGS = 1 << TAG_W;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int DRAIN_LIMIT = 4000;
  localparam int SURFACES_PER_SIZE = 2;
  localparam int SURF_BLOCKS = SURF_BLOCKS_X * SURF_BLOCKS_Y;
  localparam real TARGET_RATE = 0.25;

  logic             clk;
  logic             rst_n;

  // Compressor input
  logic             c_valid;
  logic             c_ready;
  logic [    511:0] c_data;
  logic [      1:0] c_poison;
  logic [      1:0] c_format;
  logic [     31:0] c_clear;
  logic [TAG_W-1:0] c_tag;

  // Compressed link
  logic             z_valid;
  logic             z_ready;
  logic [      3:0] z_code;
  logic [      3:0] z_sectors;
  logic [      1:0] z_beat;
  logic             z_last;
  logic [    511:0] z_data;
  logic [      1:0] z_poison;
  logic [TAG_W-1:0] z_tag;
  logic [      1:0] z_format;

  // Whole blocks into the decompressor
  logic             b_valid;
  logic             b_ready;
  logic [      3:0] b_code;
  logic [TAG_W-1:0] b_tag;
  logic [   2047:0] b_data;
  logic [      7:0] b_poison;

  // Decompressor output
  logic             d_valid;
  logic             d_ready;
  logic [      1:0] d_beat;
  logic             d_last;
  logic [    511:0] d_data;
  logic             d_poison;
  logic [TAG_W-1:0] d_tag;

  thb_zcomp #(
      .TAG_WIDTH(TAG_W)
  ) u_comp (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  (c_valid),
      .s_ready  (c_ready),
      .s_data   (c_data),
      .s_poison (c_poison),
      .s_format (c_format),
      .s_clear  (c_clear),
      .s_tag    (c_tag),
      .m_valid  (z_valid),
      .m_ready  (z_ready),
      .m_code   (z_code),
      .m_sectors(z_sectors),
      .m_beat   (z_beat),
      .m_last   (z_last),
      .m_data   (z_data),
      .m_poison (z_poison),
      .m_tag    (z_tag)
  );

  thb_zdecomp #(
      .TAG_WIDTH(TAG_W)
  ) u_decomp (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (b_valid),
      .s_ready (b_ready),
      .s_code  (b_code),
      .s_format(tag_format[b_tag]),
      .s_clear (tag_clear[b_tag]),
      .s_line  (tag_line[b_tag]),
      .s_tag   (b_tag),
      .s_data  (b_data),
      .s_poison(b_poison),
      .m_valid (d_valid),
      .m_ready (d_ready),
      .m_beat  (d_beat),
      .m_last  (d_last),
      .m_data  (d_data),
      .m_poison(d_poison),
      .m_tag   (d_tag)
  );

  // Surface fields ride beside the link, looked up by tag
  logic [1:0] tag_format[TAGS];
  logic [31:0] tag_clear[TAGS];
  logic tag_line[TAGS];

  assign z_format = tag_format[z_tag];

  // Compressed beats are gathered into a whole block, which is offered to the
  // decompressor from the cycle after its last beat
  assign z_ready  = !b_valid || b_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else begin
      if (b_valid && b_ready) b_valid <= 1'b0;
      if (z_valid && z_ready) begin
        if (z_beat == 2'd0) begin
          b_code   <= z_code;
          b_tag    <= z_tag;
          b_poison <= '0;
        end
        b_data[512*z_beat+:512] <= z_data;
        b_poison[2*z_beat+:2] <= z_poison;
        if (z_last) b_valid <= 1'b1;
      end
    end
  end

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
          "watchdog: no finish after %0d cycles (sent %0d, decoded %0d)",
          cycle,
          sent_q.size(),
          decoded
      );
  end

  // ===========================================================================
  // Blocks and surfaces
  // ===========================================================================

  typedef struct {
    zblock_t     block;
    logic [1:0]  fmt;
    logic [31:0] clear;
    zenc_t       enc;
    int          surface;
  } rt_block_t;

  typedef struct {
    logic [1:0] fmt;
    tri_size_t  size;
    int         triangles;
    int         sectors;
    int         codes[16];
  } surface_t;

  rt_block_t blocks  [$];
  surface_t  surfaces[$];

  function automatic string size_name(tri_size_t size);
    case (size)
      TRI_LARGE:  return "large";
      TRI_MEDIUM: return "medium";
      default:    return "small";
    endcase
  endfunction

  task automatic build_surfaces();
    surface_t s;
    rt_block_t b;
    logic [31:0] clear;
    for (int f = 0; f < 3; f++) begin
      for (int z = 0; z < 3; z++) begin
        for (int r = 0; r < SURFACES_PER_SIZE; r++) begin
          s.fmt = 2'(f);
          s.size = tri_size_t'(z);
          s.triangles = (s.size == TRI_LARGE) ? 2 + $urandom_range(0, 2) : (s.size == TRI_MEDIUM) ?
              6 + $urandom_range(0, 10) : 20 + $urandom_range(0, 40);
          s.sectors = 0;
          for (int c = 0; c < 16; c++) s.codes[c] = 0;
          clear = (f == 0) ? 32'hFFFF_FFFF : (f == 1) ? 32'h00FF_FFFF : 32'h3F80_0000;
          random_surface(s.fmt, (f == 0) ? 64'hFFFF : longint'(clear), s.triangles, s.size);
          for (int by = 0; by < SURF_BLOCKS_Y; by++) begin
            for (int bx = 0; bx < SURF_BLOCKS_X; bx++) begin
              b.block = surface_block(bx, by);
              b.fmt = s.fmt;
              b.clear = clear;
              b.enc = encode(b.block, b.fmt, b.clear, 8'h00);
              b.surface = surfaces.size();
              blocks.push_back(b);
            end
          end
          surfaces.push_back(s);
        end
      end
    end
  endtask

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  typedef struct {
    int               index;
    logic [TAG_W-1:0] tag;
    logic             line;
  } sent_t;

  sent_t sent_q[$];
  sent_t link_q[$];
  int    c_fires;
  int    link_beat;
  int    out_beat;
  int    decoded;
  int    errors;
  int    case_file_count;
  bit    count_sizes;
  longint first_out_cycles[$];

  task automatic report_failure(sent_t s, string what, int beat, logic [511:0] seen);
    rt_block_t b;
    string text;
    string path;
    int fd;
    b = blocks[s.index];
    text = $sformatf(
        "# zcodec_rt case surface %0d block %0d\nformat %s\nclear %08h\nline %0d\nblock\n%smodel code %s k %0d\nmodel payload\n%sproblem %s\nseen beat %0d\n%0128h\n",
        b.surface,
        s.index,
        format_name(
            b.fmt
        ),
        b.clear,
        s.line,
        block_hex(
            b.block
        ),
        code_name(
            b.enc.code
        ),
        b.enc.sectors,
        block_hex(
            b.enc.payload
        ),
        what,
        beat,
        seen
    );
    $display("MISMATCH at cycle %0d\n%s", cycle, text);
    if (case_file_count == 0) void'($system("mkdir -p build/zcodec/cases"));
    path = $sformatf("build/zcodec/cases/zcodec_rt_%0d.txt", case_file_count);
    fd   = $fopen(path, "w");
    if (fd != 0) begin
      $fwrite(fd, "%s", text);
      $fclose(fd);
      $display("case written to %s", path);
    end
    case_file_count++;
    errors++;
    $fatal(1, "zcodec_rt: %s", what);
  endtask

  // Stalls in the back-to-back pass, by the block at the head of the link
  int input_stalls;
  int link_stalls;

  always @(posedge clk) begin
    if (rst_n && c_valid && c_ready) c_fires <= c_fires + 1;
    if (rst_n && count_sizes && c_valid && !c_ready) input_stalls++;
    if (rst_n && count_sizes && z_valid && !z_ready) begin
      link_stalls++;
      if (link_stalls <= 8)
        $display(
            "zcodec_rt: link stall at cycle %0d, %s %s beat %0d, previous %s",
            cycle,
            code_name(
                z_code
            ),
            format_name(
                z_format
            ),
            z_beat,
            (link_q.size() > 0) ? code_name(
                blocks[link_q[$].index].enc.code
            ) : "none"
        );
    end
  end

  // Compressed beats against the model's code and payload
  always @(posedge clk) begin
    if (!rst_n) begin
      link_beat <= 0;
    end else if (z_valid && z_ready) begin
      sent_t s;
      rt_block_t b;
      int beats;
      if (sent_q.size() == 0) $fatal(1, "zcodec_rt: compressed beat with no block sent");
      s = sent_q[0];
      b = blocks[s.index];
      beats = payload_beats(int'(b.enc.sectors));
      if (z_code !== b.enc.code)
        report_failure(s, "code differs from the model", link_beat, z_data);
      if (z_sectors !== b.enc.sectors) report_failure(s, "sector count", link_beat, z_data);
      if (z_tag !== s.tag) report_failure(s, "compressor tag", link_beat, z_data);
      if (z_beat !== 2'(link_beat)) report_failure(s, "compressor beat index", link_beat, z_data);
      if (z_data !== beat_of(b.enc.payload, link_beat))
        report_failure(s, "payload differs from the model", link_beat, z_data);
      if (z_poison !== 2'b00) report_failure(s, "compressor poison", link_beat, z_data);
      if (link_beat == beats - 1) begin
        if (z_last !== 1'b1) report_failure(s, "compressor m_last", link_beat, z_data);
        if (count_sizes) begin
          surfaces[b.surface].sectors += int'(b.enc.sectors);
          surfaces[b.surface].codes[b.enc.code]++;
        end
        link_q.push_back(sent_q.pop_front());
        link_beat <= 0;
      end else begin
        link_beat <= link_beat + 1;
      end
    end
  end

  // Decoded beats against the original block in s_line order
  always @(posedge clk) begin
    if (!rst_n) begin
      out_beat <= 0;
    end else if (d_valid && d_ready) begin
      sent_t s;
      int want_beat;
      if (link_q.size() == 0) $fatal(1, "zcodec_rt: decoded beat with no block compressed");
      s = link_q[0];
      want_beat = s.line ? (out_beat + 2) % 4 : out_beat;
      if (out_beat == 0) first_out_cycles.push_back(cycle);
      if (d_beat !== 2'(want_beat)) report_failure(s, "decoded beat index", out_beat, d_data);
      if (d_last !== (out_beat == 3)) report_failure(s, "decoded m_last", out_beat, d_data);
      if (d_poison !== 1'b0) report_failure(s, "decoded block poisoned", want_beat, d_data);
      if (d_tag !== s.tag) report_failure(s, "decoded tag", want_beat, d_data);
      if (d_data !== beat_of(blocks[s.index].block, want_beat))
        report_failure(s, "decoded block differs from the original", want_beat, d_data);
      if (out_beat == 3) begin
        void'(link_q.pop_front());
        decoded++;
        out_beat <= 0;
      end else begin
        out_beat <= out_beat + 1;
      end
    end
  end

  // ===========================================================================
  // Drivers
  // ===========================================================================

  int gap_percent;
  int ready_percent;
  int next_tag;

  always @(negedge clk) begin
    if (ready_percent >= 100) d_ready <= 1'b1;
    else d_ready <= ($urandom_range(0, 99) < ready_percent);
  end

  task automatic send_block(int index);
    sent_t s;
    int accepted;
    s.index = index;
    s.tag   = TAG_W'(next_tag);
    s.line  = 1'($urandom_range(0, 1));
    next_tag++;
    tag_format[s.tag] = blocks[index].fmt;
    tag_clear[s.tag]  = blocks[index].clear;
    tag_line[s.tag]   = s.line;
    sent_q.push_back(s);
    for (int b = 0; b < 4; b++) begin
      while (gap_percent > 0 && $urandom_range(
          0, 99
      ) < gap_percent) begin
        c_valid = 1'b0;
        @(negedge clk);
      end
      c_valid  = 1'b1;
      c_data   = beat_of(blocks[index].block, b);
      c_poison = 2'b00;
      c_format = (b == 0) ? blocks[index].fmt : 2'($urandom);
      c_clear  = (b == 0) ? blocks[index].clear : $urandom;
      c_tag    = (b == 0) ? s.tag : TAG_W'($urandom);
      accepted = c_fires;
      do @(negedge clk); while (c_fires == accepted);
      c_valid = 1'b0;
    end
  endtask

  task automatic wait_drain();
    int waited;
    waited = 0;
    while (sent_q.size() != 0 || link_q.size() != 0) begin
      @(negedge clk);
      waited++;
      if (waited > DRAIN_LIMIT)
        $fatal(
            1,
            "zcodec_rt: %0d blocks still owed after %0d cycles",
            sent_q.size() + link_q.size(),
            waited
        );
    end
    repeat (4) @(negedge clk);
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================

  initial begin
    real rate;
    longint span;
    int first;
    int total_sectors;
    int raw_bytes;
    string line;

    c_fires = 0;
    input_stalls = 0;
    link_stalls = 0;
    link_beat = 0;
    out_beat = 0;
    decoded = 0;
    errors = 0;
    case_file_count = 0;
    count_sizes = 1;
    gap_percent = 0;
    ready_percent = 100;
    next_tag = 0;
    for (int t = 0; t < TAGS; t++) begin
      tag_format[t] = '0;
      tag_clear[t]  = '0;
      tag_line[t]   = 1'b0;
    end
    rst_n = 1'b0;
    c_valid = 1'b0;
    c_data = '0;
    c_poison = '0;
    c_format = '0;
    c_clear = '0;
    c_tag = '0;
    d_ready = 1'b1;

    build_surfaces();
    $display("zcodec_rt: %0d surfaces, %0d blocks", surfaces.size(), blocks.size());
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Back to back with the output always ready
    first = first_out_cycles.size();
    foreach (blocks[i]) send_block(i);
    c_valid = 1'b0;
    wait_drain();
    span = first_out_cycles[first+blocks.size()-1] - first_out_cycles[first];
    rate = real'(blocks.size() - 1) / real'(span);
    count_sizes = 0;
    $display("zcodec_rt: back-to-back pass done at cycle %0d", cycle);

    // Random input gaps and output back-pressure
    for (int i = 0; i < blocks.size(); i++) begin
      if (i % 32 == 0) begin
        gap_percent   = $urandom_range(0, 2) * 20;
        ready_percent = 30 + $urandom_range(0, 7) * 10;
      end
      send_block(i);
    end
    c_valid = 1'b0;
    ready_percent = 100;
    wait_drain();
    $display("zcodec_rt: gaps and back-pressure pass done at cycle %0d", cycle);

    // Compressed size of each surface
    $display("");
    $display("Round trip results, payload bytes per surface of %0d blocks (raw %0d bytes)",
             SURF_BLOCKS, SURF_BLOCKS * 256);
    $display("  %-4s %-6s %-7s %-9s %-8s %-7s %s", "surf", "format", "size", "triangles",
             "sectors", "bytes", "of raw");
    total_sectors = 0;
    foreach (surfaces[i]) begin
      line = "";
      for (int c = 0; c < 16; c++)
      if (surfaces[i].codes[c] != 0)
        line = {line, $sformatf(" %s %0d", code_name(4'(c)), surfaces[i].codes[c])};
      $display("  %-4d %-6s %-7s %-9d %-8d %-7d %5.1f%%  %s", i, format_name(surfaces[i].fmt),
               size_name(surfaces[i].size), surfaces[i].triangles, surfaces[i].sectors,
               surfaces[i].sectors * 32,
               100.0 * real'(surfaces[i].sectors) / real'(SURF_BLOCKS * 8), line);
      total_sectors += surfaces[i].sectors;
    end
    raw_bytes = blocks.size() * 256;
    $display("  all surfaces: %0d bytes of %0d raw (%.1f%%)", total_sectors * 32, raw_bytes,
             100.0 * real'(total_sectors * 32) / real'(raw_bytes));
    $display(
        "  blocks decoded %0d, decoded first beats %.4f blocks/cycle over the pass, target %.4f",
        decoded, rate, TARGET_RATE);
    $display("  back-to-back pass: compressor input stalls %0d, decompressor input stalls %0d",
             input_stalls, link_stalls);

    if (decoded != 2 * blocks.size())
      $fatal(1, "zcodec_rt: %0d of %0d blocks decoded", decoded, 2 * blocks.size());
    // The decoded stream lags by at most the spread of decompressor latency, so the sustained
    // rate is judged by stalls on both inputs while the compressor input runs back to back.
    if (input_stalls != 0 || link_stalls != 0)
      $fatal(
          1,
          "zcodec_rt: stalls with back-to-back input, %0d at the compressor, %0d at the link",
          input_stalls,
          link_stalls
      );
    $display("TEST PASSED");
    $finish;
  end

endmodule
