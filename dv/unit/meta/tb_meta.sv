// =============================================================================
// tb_meta.sv
// Unit testbench for the metadata cache and surface lookup
// =============================================================================

`include "thb_defs.vh"

`define META_TAG_MEM(w) u_dut.u_pipe.gen_way[w].u_ram.mem_reg
`define META_DATA_MEM(i) u_dut.u_data.gen_word[i].u_ram.mem_reg

module tb_meta;

  // ===========================================================================
  // Parameters and types
  // ===========================================================================

  localparam int SLICE_ID = 2;
  localparam int READ_LATENCY = 192;
  localparam int WRITE_LATENCY = 160;
  localparam int WB_SLOTS = 4;
  localparam int TAGS = 128;
  localparam int RANDOM_OPS = 6000;
  localparam longint WATCHDOG_CYCLES = 400000;

  localparam logic [3:0] CLEAR = `THB_ZCODE_CLEAR;
  localparam logic [3:0] POISON = `THB_ZCODE_POISON;
  localparam logic [1:0] OP_READ = `THB_META_OP_READ;
  localparam logic [1:0] OP_WRITE = `THB_META_OP_WRITE;
  localparam logic [1:0] OP_CLEAR = `THB_META_OP_CLEAR;

  typedef logic [33:0] line_t;
  typedef logic [511:0] image_t;

  typedef struct {
    logic [1:0] op;
    line_t      line;
    logic [6:0] nibble;
    logic [3:0] value;
    logic [6:0] tag;
  } op_t;

  typedef struct {
    logic [3:0] tag;
    line_t      line;
    longint     due;
  } read_t;

  typedef struct {
    line_t      line;
    image_t     data;
    logic [7:0] poison;
    longint     due;
  } write_t;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                          clk;
  logic                          rst_n;
  logic                          surf_wr_valid;
  logic [ `THB_SURF_INDEX_W-1:0] surf_wr_index;
  logic [       `THB_SURF_W-1:0] surf_wr_data;
  logic                          look_valid;
  logic [       `THB_ADDR_W-1:0] look_addr;
  logic                          look_out_valid;
  logic                          look_managed;
  logic                          look_compress;
  logic [ `THB_SURF_INDEX_W-1:0] look_surface;
  logic [       `THB_ZFMT_W-1:0] look_format;
  logic [                  31:0] look_clear;
  logic [       `THB_ADDR_W-1:0] look_meta_line;
  logic [`THB_META_NIBBLE_W-1:0] look_nibble;
  logic                          code_valid;
  logic                          code_ready;
  op_t                           code_cur;
  logic                          resp_valid;
  logic                          resp_ready;
  logic [   `THB_META_TAG_W-1:0] resp_tag;
  logic [      `THB_ZCODE_W-1:0] resp_value;
  logic                          resp_err;
  logic                          rd_valid;
  logic                          rd_ready;
  logic [       `THB_ADDR_W-1:0] rd_addr;
  logic [   `THB_META_TRK_W-1:0] rd_tag;
  logic                          fill_valid;
  logic                          fill_ready;
  logic [       `THB_BEAT_W-1:0] fill_data;
  logic [   `THB_META_TRK_W-1:0] fill_tag;
  logic                          fill_err;
  logic [     `THB_POISON_W-1:0] fill_poison;
  logic                          wb_valid;
  logic                          wb_ready;
  logic [       `THB_ADDR_W-1:0] wb_addr;
  logic [       `THB_BEAT_W-1:0] wb_data;
  logic [     `THB_POISON_W-1:0] wb_poison;
  logic                          wb_done_valid;
  logic [       `THB_ADDR_W-1:0] wb_done_addr;
  logic                          wb_done_err;
  logic                          maint_valid;
  logic                          maint_ready;
  logic [ `THB_META_MAINT_W-1:0] maint_op;
  logic                          maint_done;
  logic                          maint_err;
  logic                          lost_valid;
  logic                          lost_ready;
  logic [       `THB_ADDR_W-1:0] lost_line;
  logic                          evt_valid;
  logic [        `THB_EVT_W-1:0] evt_data;
  logic                          init_done;

  thb_meta #(
      .SLICE_ID(SLICE_ID)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_surf_wr_valid (surf_wr_valid),
      .s_surf_wr_index (surf_wr_index),
      .s_surf_wr_data  (surf_wr_data),
      .s_look_valid    (look_valid),
      .s_look_addr     (look_addr),
      .m_look_valid    (look_out_valid),
      .m_look_managed  (look_managed),
      .m_look_compress (look_compress),
      .m_look_surface  (look_surface),
      .m_look_format   (look_format),
      .m_look_clear    (look_clear),
      .m_look_meta_line(look_meta_line),
      .m_look_nibble   (look_nibble),
      .s_code_valid    (code_valid),
      .s_code_ready    (code_ready),
      .s_code_op       (code_cur.op),
      .s_code_line     ({code_cur.line, 6'd0}),
      .s_code_nibble   (code_cur.nibble),
      .s_code_value    (code_cur.value),
      .s_code_tag      (code_cur.tag),
      .m_code_valid    (resp_valid),
      .m_code_ready    (resp_ready),
      .m_code_tag      (resp_tag),
      .m_code_value    (resp_value),
      .m_code_err      (resp_err),
      .m_rd_valid      (rd_valid),
      .m_rd_ready      (rd_ready),
      .m_rd_addr       (rd_addr),
      .m_rd_tag        (rd_tag),
      .s_fill_valid    (fill_valid),
      .s_fill_ready    (fill_ready),
      .s_fill_data     (fill_data),
      .s_fill_tag      (fill_tag),
      .s_fill_err      (fill_err),
      .s_fill_poison   (fill_poison),
      .m_wb_valid      (wb_valid),
      .m_wb_ready      (wb_ready),
      .m_wb_addr       (wb_addr),
      .m_wb_data       (wb_data),
      .m_wb_poison     (wb_poison),
      .s_wb_done_valid (wb_done_valid),
      .s_wb_done_addr  (wb_done_addr),
      .s_wb_done_err   (wb_done_err),
      .s_maint_valid   (maint_valid),
      .s_maint_ready   (maint_ready),
      .s_maint_op      (maint_op),
      .m_maint_done    (maint_done),
      .m_maint_err     (maint_err),
      .m_lost_valid    (lost_valid),
      .m_lost_ready    (lost_ready),
      .m_lost_line     (lost_line),
      .m_evt_valid     (evt_valid),
      .m_evt_data      (evt_data),
      .init_done       (init_done)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // Memory holds the lines written back, logical holds every line as the
  // accepted operations left it
  image_t                  mem_image        [line_t];
  logic   [           7:0] mem_poison       [line_t];
  image_t                  logical          [line_t];
  logic   [           3:0] exp_value        [  TAGS];
  bit                      exp_err          [  TAGS];
  bit                      exp_after_lost   [  TAGS];
  line_t                   exp_line         [  TAGS];
  bit                      tag_busy         [  TAGS];
  longint                  tag_accept       [  TAGS];
  longint                  hit_latency;
  int                      reads_open;

  longint                  cycle;
  longint                  accept_cycle;
  int                      accepted;
  op_t                     op_q             [     $];
  int                      gap_max;
  int                      resp_ready_pct;
  int                      rd_ready_pct;
  int                      wb_ready_pct;

  // Memory model state
  read_t                   read_q           [     $];
  write_t                  write_q          [     $];
  int                      reads_of         [line_t];
  int                      writes_of        [line_t];
  int                      fail_next        [line_t];
  logic   [         127:0] fail_known       [line_t];
  bit                      lost_mode        [line_t];
  bit                      lost_expected    [line_t];
  int                      lost_count       [line_t];
  longint                  lost_cycle       [line_t];
  int                      err_responses;
  bit                      wb_fail_next     [line_t];
  bit                      maint_err_seen;
  logic   [           7:0] poison_next      [line_t];
  int                      fills_open;
  longint                  first_fill_cycle;
  int                      rd_max_open;
  int                      rd_total;
  int                      wb_total;

  // Events
  logic   [`THB_EVT_W-1:0] evt_q            [     $];
  longint                  reset_cycle;
  longint                  init_cycle;
  bit                      tb_maint_busy;

  // A named check that lets the run go on to its verdict.
  // dv/known_failures.txt matches the name after CHECK FAILED.
  string check_errors[$];

  function automatic void check_failed(string name, string text);
    $display("CHECK FAILED %s: %s", name, text);
    check_errors.push_back(name);
  endfunction

  task automatic run_verdict();
    if (check_errors.size() != 0) begin
      $display("TEST FAILED %0d checks", check_errors.size());
      $fatal(1, "%0d checks failed", check_errors.size());
    end
    $display("TEST PASSED");
    $finish;
  endtask

  // First cycle in which init_done is seen after a reset
  always @(posedge clk) begin
    if (rst_n && init_done && (init_cycle < 0)) init_cycle = cycle;
  end

  function automatic image_t default_image(line_t line);
    image_t value;
    logic [63:0] seed;
    seed = {30'd0, line} * 64'h9E37_79B9_7F4A_7C15;
    for (int i = 0; i < 8; i++) begin
      seed = seed ^ (seed >> 29);
      seed = seed * 64'hBF58_476D_1CE4_E5B9 + 64'(i);
      value[i*64+:64] = seed;
    end
    return value;
  endfunction

  function automatic image_t mem_get(line_t line);
    return mem_image.exists(line) ? mem_image[line] : default_image(line);
  endfunction

  function automatic image_t logical_get(line_t line);
    return logical.exists(line) ? logical[line] : mem_get(line);
  endfunction

  function automatic logic [3:0] nibble_of(image_t image, int nibble);
    return image[nibble*4+:4];
  endfunction

  // Acceptance updates the model. An operation parked on a read that fails
  // sees only the codes written since, every other code as unknown. On a
  // line that is lost every READ is unknown and every write is dropped.
  function automatic void model_accept(op_t o);
    image_t image;
    bit     failing;
    bit     lost;
    image   = logical_get(o.line);
    failing = fail_known.exists(o.line);
    lost    = lost_mode.exists(o.line);
    if (lost && (o.op != OP_READ)) return;
    case (o.op)
      OP_READ: begin
        exp_value[o.tag] = nibble_of(image, int'(o.nibble));
        exp_err[o.tag] = 1'b0;
        exp_after_lost[o.tag] = lost;
        if (lost || (failing && !fail_known[o.line][o.nibble])) begin
          exp_value[o.tag] = POISON;
          exp_err[o.tag]   = 1'b1;
        end
        exp_line[o.tag] = o.line;
      end
      OP_WRITE: begin
        image[o.nibble*4+:4] = o.value;
        logical[o.line] = image;
        if (failing) fail_known[o.line][o.nibble] = 1'b1;
      end
      default: begin
        logical[o.line] = {128{CLEAR}};
        if (failing) fail_known[o.line] = '1;
      end
    endcase
  endfunction

  // ===========================================================================
  // Code driver and response monitor
  // ===========================================================================

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: run passed %0d cycles", WATCHDOG_CYCLES);
    resp_ready <= ($urandom_range(99, 0) < resp_ready_pct);
    if (!rst_n) begin
      code_valid <= 1'b0;
    end else begin
      if (code_valid && code_ready) begin
        model_accept(code_cur);
        tag_accept[code_cur.tag] = cycle;
        accept_cycle = cycle;
        accepted++;
      end
      if (!code_valid || code_ready) begin
        if ((op_q.size() != 0) && ($urandom_range(gap_max, 0) == 0)) begin
          code_cur   <= op_q.pop_front();
          code_valid <= 1'b1;
        end else begin
          code_valid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && resp_valid && resp_ready) begin
      if (cycle - tag_accept[resp_tag] < hit_latency) hit_latency = cycle - tag_accept[resp_tag];
      if (!tag_busy[resp_tag]) $fatal(1, "response for tag %0d, which has no READ open", resp_tag);
      // An unknown code is a named check, so that the run goes on
      if ((resp_err !== exp_err[resp_tag]) ||
          (exp_err[resp_tag] && (resp_value !== exp_value[resp_tag]))) begin
        check_failed("code_err", $sformatf("READ tag %0d line %h: got %h error %b, expected %h error %b",
                                           resp_tag, exp_line[resp_tag], resp_value, resp_err,
                                           exp_value[resp_tag], exp_err[resp_tag]));
      end else if (resp_value !== exp_value[resp_tag]) begin
        $fatal(1, "READ tag %0d line %h: got %h, expected %h", resp_tag, exp_line[resp_tag],
               resp_value, exp_value[resp_tag]);
      end
      if (exp_after_lost[resp_tag] &&
          !(lost_cycle.exists(exp_line[resp_tag]) && (lost_cycle[exp_line[resp_tag]] < cycle))) begin
        check_failed("lost_order", $sformatf(
                     "READ tag %0d line %h answered before the line was reported lost", resp_tag,
                     exp_line[resp_tag]));
      end
      if (resp_err) err_responses++;
      tag_busy[resp_tag] = 1'b0;
      reads_open--;
    end
  end

  always @(posedge clk) begin
    if (rst_n && evt_valid) evt_q.push_back(evt_data);
  end

  // Lost line reports, held with a stable line until taken
  logic        lost_held;
  logic [39:0] lost_held_line;

  always @(posedge clk) begin
    if (!rst_n) begin
      lost_held <= 1'b0;
    end else begin
      if (lost_held && (!lost_valid || (lost_line !== lost_held_line))) begin
        check_failed("lost_stable", $sformatf("lost line %h dropped or changed before ready",
                                              lost_held_line));
      end
      lost_held      <= lost_valid && !lost_ready;
      lost_held_line <= lost_line;
      if (lost_valid && lost_ready) begin
        line_t line;
        line = lost_line[39:6];
        lost_count[line] = lost_count.exists(line) ? lost_count[line] + 1 : 1;
        lost_cycle[line] = cycle;
        if (!lost_expected.exists(line) || (lost_line[5:0] != 6'd0)) begin
          check_failed("lost_unexpected", $sformatf("line %h reported lost", lost_line));
        end
      end
    end
  end

  // ===========================================================================
  // Memory model
  // ===========================================================================

  // Reads
  always @(posedge clk) begin
    rd_ready <= ($urandom_range(99, 0) < rd_ready_pct);
    if (rst_n && rd_valid && rd_ready) begin
      line_t line;
      line = rd_addr[39:6];
      read_q.push_back('{tag: rd_tag, line: line,
                       due: cycle + longint'(READ_LATENCY) + longint'($urandom_range(24, 0))});
      reads_of[line] = reads_of.exists(line) ? reads_of[line] + 1 : 1;
      rd_total++;
      fills_open++;
      if (fills_open > rd_max_open) rd_max_open = fills_open;
    end
  end

  // Fills, out of order once due
  always @(posedge clk) begin
    if (!rst_n) begin
      fill_valid <= 1'b0;
    end else begin
      if (fill_valid && fill_ready) begin
        fill_valid <= 1'b0;
        fills_open--;
        if (first_fill_cycle < 0) first_fill_cycle = cycle;
      end
      if ((!fill_valid || fill_ready) && ($urandom_range(3, 0) != 0)) begin
        int pick;
        pick = -1;
        for (int i = 0; i < read_q.size(); i++) begin
          if ((read_q[i].due <= cycle) && ((pick < 0) || ($urandom_range(1, 0) == 0))) pick = i;
        end
        if (pick >= 0) begin
          read_t r;
          r = read_q[pick];
          read_q.delete(pick);
          fill_valid  <= 1'b1;
          fill_tag    <= r.tag;
          fill_data   <= mem_get(r.line);
          fill_err    <= 1'b0;
          fill_poison <= mem_poison.exists(r.line) ? mem_poison[r.line] : 8'd0;
          if (fail_next.exists(r.line)) begin
            fill_err <= 1'b1;
            for (int i = 0; i < 16; i++) fill_data[i*32+:32] <= $urandom();
            if (fail_next[r.line] > 1) fail_next[r.line]--;
            else fail_next.delete(r.line);
          end
          if (poison_next.exists(r.line)) begin
            fill_poison <= poison_next[r.line];
            poison_next.delete(r.line);
          end
        end
      end
    end
  end

  // Write-backs, at most four open as in the slice, done in order per line
  always @(posedge clk) begin
    wb_ready <= (write_q.size() < WB_SLOTS - 1) && ($urandom_range(99, 0) < wb_ready_pct);
    wb_done_valid <= 1'b0;
    wb_done_err   <= 1'b0;
    if (rst_n) begin
      if (wb_valid && wb_ready) begin
        longint due;
        line_t  line;
        line = wb_addr[39:6];
        due  = cycle + longint'(WRITE_LATENCY) + longint'($urandom_range(40, 0));
        foreach (write_q[i])
        if ((write_q[i].line == line) && (write_q[i].due >= due)) due = write_q[i].due + 1;
        write_q.push_back('{line: line, data: wb_data, poison: wb_poison, due: due});
        writes_of[line] = writes_of.exists(line) ? writes_of[line] + 1 : 1;
        wb_total++;
      end
      for (int i = 0; i < write_q.size(); i++) begin
        if (write_q[i].due <= cycle) begin
          // A failed write leaves memory as it was
          if (wb_fail_next.exists(write_q[i].line)) begin
            wb_done_err <= 1'b1;
            wb_fail_next.delete(write_q[i].line);
          end else begin
            mem_image[write_q[i].line]  = write_q[i].data;
            mem_poison[write_q[i].line] = write_q[i].poison;
          end
          wb_done_valid <= 1'b1;
          wb_done_addr  <= {write_q[i].line, 6'd0};
          write_q.delete(i);
          break;
        end
      end
    end
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic line_t make_line(int set, int high);
    return {26'(high), 6'(set), 2'(SLICE_ID)};
  endfunction

  task automatic issue(logic [1:0] op, line_t line, int nibble, logic [3:0] value = 4'd0);
    op_t o;
    o.op     = op;
    o.line   = line;
    o.nibble = 7'(nibble);
    o.value  = value;
    o.tag    = 7'd0;
    if (op == OP_READ) begin
      int tag;
      do begin
        tag = $urandom_range(TAGS - 1, 0);
        if (tag_busy[tag]) begin
          tag = -1;
          for (int i = 0; i < TAGS; i++) if (!tag_busy[i]) tag = i;
          if (tag < 0) @(posedge clk);
        end
      end while (tag < 0);
      tag_busy[tag] = 1'b1;
      reads_open++;
      o.tag = 7'(tag);
    end
    op_q.push_back(o);
  endtask

  // Every queued operation accepted, every READ answered, memory idle
  task automatic wait_quiet();
    int calm;
    calm = 0;
    while (calm < 80) begin
      @(posedge clk);
      if ((op_q.size() == 0) && !code_valid && (reads_open == 0) && (read_q.size() == 0) &&
          !fill_valid && (write_q.size() == 0) && !wb_valid && !rd_valid) begin
        calm++;
      end else begin
        calm = 0;
      end
    end
  endtask

  // A reset ends the wait
  task automatic maint(logic [1:0] op);
    while (tb_maint_busy) @(posedge clk);
    tb_maint_busy = 1'b1;
    @(negedge clk);
    maint_op    = op;
    maint_valid = 1'b1;
    while (!maint_ready && rst_n) @(negedge clk);
    @(posedge clk);
    @(negedge clk);
    maint_valid = 1'b0;
    while (!maint_done && rst_n) @(negedge clk);
    maint_err_seen = maint_err;
    tb_maint_busy  = 1'b0;
  endtask

  always @(posedge clk) begin
    if (rst_n && maint_err && !maint_done) $fatal(1, "maintenance error without done");
  end

  // Flush, then memory must hold every line of the model
  task automatic flush_and_compare(string label);
    wait_quiet();
    maint(`THB_META_MAINT_FLUSH);
    if (write_q.size() != 0)
      $fatal(1, "%s: flush done with %0d writes open", label, write_q.size());
    foreach (logical[line]) begin
      if (mem_get(line) !== logical[line]) begin
        $fatal(1, "%s: line %h in memory %h, expected %h", label, line, mem_get(line),
               logical[line]);
      end
    end
  endtask

  // Invalidate: the model drops what the cache held
  task automatic invalidate_all();
    wait_quiet();
    maint(`THB_META_MAINT_INVAL);
    logical.delete();
  endtask

  // Way holding a line, -1 when absent (backdoor)
  function automatic int find_way(line_t line);
    for (int w = 0; w < 4; w++) begin
      logic [36:0] coded;
      case (w)
        0: coded = `META_TAG_MEM(0) [line[7:2]];
        1: coded = `META_TAG_MEM(1) [line[7:2]];
        2: coded = `META_TAG_MEM(2) [line[7:2]];
        default: coded = `META_TAG_MEM(3) [line[7:2]];
      endcase
      if (coded[0] && (coded[29:2] == {line[33:8], line[1:0]})) return w;
    end
    return -1;
  endfunction

  function automatic void flip_tag(int set, int way, int bit_index);
    case (way)
      0: `META_TAG_MEM(0) [set][bit_index] = ~`META_TAG_MEM(0) [set][bit_index];
      1: `META_TAG_MEM(1) [set][bit_index] = ~`META_TAG_MEM(1) [set][bit_index];
      2: `META_TAG_MEM(2) [set][bit_index] = ~`META_TAG_MEM(2) [set][bit_index];
      default: `META_TAG_MEM(3) [set][bit_index] = ~`META_TAG_MEM(3) [set][bit_index];
    endcase
  endfunction

  function automatic void flip_data(int row, int word, int bit_index);
    case (word)
      0: `META_DATA_MEM(0) [row][bit_index] = ~`META_DATA_MEM(0) [row][bit_index];
      1: `META_DATA_MEM(1) [row][bit_index] = ~`META_DATA_MEM(1) [row][bit_index];
      2: `META_DATA_MEM(2) [row][bit_index] = ~`META_DATA_MEM(2) [row][bit_index];
      3: `META_DATA_MEM(3) [row][bit_index] = ~`META_DATA_MEM(3) [row][bit_index];
      4: `META_DATA_MEM(4) [row][bit_index] = ~`META_DATA_MEM(4) [row][bit_index];
      5: `META_DATA_MEM(5) [row][bit_index] = ~`META_DATA_MEM(5) [row][bit_index];
      6: `META_DATA_MEM(6) [row][bit_index] = ~`META_DATA_MEM(6) [row][bit_index];
      default: `META_DATA_MEM(7) [row][bit_index] = ~`META_DATA_MEM(7) [row][bit_index];
    endcase
  endfunction

  // One event of the given source and severity, on the given line
  task automatic expect_event(logic [3:0] source, bit severity, line_t line, string label);
    logic [`THB_EVT_W-1:0] e;
    repeat (10) @(posedge clk);
    if (evt_q.size() != 1) $fatal(1, "%s: %0d events, expected 1", label, evt_q.size());
    e = evt_q.pop_front();
    if ((e[`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB] !== source) || (e[`THB_EVT_SEV] !== severity) ||
        (e[`THB_EVT_ADDR_MSB:`THB_EVT_ADDR_LSB] !== {line, 6'd0})) begin
      $fatal(1, "%s: event %h, expected source %0d severity %0d line %h", label, e, source,
             severity, line);
    end
  endtask

  task automatic reset_dut(int cycles, bit junk_tags = 1'b0);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    // Random tag words, which the init walk must clear
    if (junk_tags) begin
      for (int w = 0; w < 4; w++) begin
        for (int s = 0; s < 64; s++) begin
          logic [36:0] junk;
          junk = {$urandom(), 5'($urandom())};
          case (w)
            0: `META_TAG_MEM(0) [s] = junk;
            1: `META_TAG_MEM(1) [s] = junk;
            2: `META_TAG_MEM(2) [s] = junk;
            default: `META_TAG_MEM(3) [s] = junk;
          endcase
        end
      end
    end
    // Memory keeps the writes it accepted and drops the reads
    foreach (write_q[i]) begin
      mem_image[write_q[i].line]  = write_q[i].data;
      mem_poison[write_q[i].line] = write_q[i].poison;
    end
    write_q.delete();
    read_q.delete();
    fills_open = 0;
    op_q.delete();
    for (int i = 0; i < TAGS; i++) tag_busy[i] = 1'b0;
    reads_open = 0;
    logical.delete();
    evt_q.delete();
    rst_n <= 1'b1;
    reset_cycle = cycle;
    init_cycle  = -1;
  endtask

  // ===========================================================================
  // Surface lookup
  // ===========================================================================

  typedef struct {
    bit          enable;
    bit          compress;
    logic [1:0]  format;
    logic [39:0] base;
    int          pitch;
    int          height;
    logic [31:0] clear;
    logic [39:0] meta;
  } surf_t;

  surf_t surf[16];

  task automatic write_surface(int index, surf_t s);
    logic [`THB_SURF_W-1:0] data;
    surf[index] = s;
    data = '0;
    data[`THB_SURF_ENABLE] = s.enable;
    data[`THB_SURF_COMPRESS] = s.compress;
    data[`THB_SURF_FMT_MSB:`THB_SURF_FMT_LSB] = s.format;
    data[`THB_SURF_BASE_MSB:`THB_SURF_BASE_LSB] = s.base[39:16];
    data[`THB_SURF_PITCH_MSB:`THB_SURF_PITCH_LSB] = 12'(s.pitch);
    data[`THB_SURF_HEIGHT_MSB:`THB_SURF_HEIGHT_LSB] = 12'(s.height);
    data[`THB_SURF_CLEAR_MSB:`THB_SURF_CLEAR_LSB] = s.clear;
    data[`THB_SURF_META_MSB:`THB_SURF_META_LSB] = s.meta[39:8];
    @(negedge clk);
    surf_wr_valid = 1'b1;
    surf_wr_index = 4'(index);
    surf_wr_data  = data;
    @(negedge clk);
    surf_wr_valid = 1'b0;
  endtask

  task automatic check_lookup(logic [39:0] addr);
    int hit_index;
    longint offset;
    longint g;
    longint j;
    logic [39:0] meta_line;
    hit_index = -1;
    for (int i = 15; i >= 0; i--) begin
      if (surf[i].enable && (surf[i].format != 2'd3) && (addr >= surf[i].base) &&
          (((longint'(addr) - longint'(surf[i].base)) >> 8) < longint'(surf[i].pitch) * surf[i].height)) begin
        hit_index = i;
      end
    end
    @(negedge clk);
    look_valid = 1'b1;
    look_addr  = addr;
    @(negedge clk);
    look_valid = 1'b0;
    if (!look_out_valid) $fatal(1, "lookup %h: no result one cycle later", addr);
    if (look_managed !== (hit_index >= 0)) begin
      $fatal(1, "lookup %h: managed %0d, expected surface %0d", addr, look_managed, hit_index);
    end
    if (hit_index >= 0) begin
      offset = longint'(addr) - longint'(surf[hit_index].base);
      g = offset >> 8;
      j = g >> 2;
      meta_line = 40'(longint'(surf[hit_index].meta) + (j >> 7) * 256 + SLICE_ID * 64);
      if ((look_surface !== 4'(hit_index)) || (look_compress !== surf[hit_index].compress) ||
          (look_format !== surf[hit_index].format) || (look_clear !== surf[hit_index].clear) ||
          (look_meta_line !== meta_line) || (look_nibble !== 7'(j % 128))) begin
        $fatal(1, "lookup %h: surface %0d line %h nibble %0d, expected %0d %h %0d", addr,
               look_surface, look_meta_line, look_nibble, hit_index, meta_line, j % 128);
      end
    end
  endtask

  task automatic test_lookup();
    surf_t s;
    for (int i = 0; i < 16; i++) begin
      s.enable   = ($urandom_range(4, 0) != 0);
      s.compress = 1'($urandom_range(1, 0));
      s.format   = 2'($urandom_range(3, 0));
      s.base     = {8'($urandom_range(255, 0)), 4'd0, 12'($urandom()), 16'd0};
      if (i < 4) s.base = {8'd0, 8'h10, 8'(i * 2 + 1), 16'd0};
      if (i == 6) s.base = surf[5].base;
      s.pitch  = $urandom_range(4095, 1);
      s.height = $urandom_range(i == 5 ? 4095 : 200, 1);
      s.clear  = $urandom();
      s.meta   = {8'($urandom_range(255, 0)), 24'($urandom()), 8'd0};
      // Bias with all lower 23 bits zero, with and without a borrow
      if (i == 0) s.meta = 40'h00_8008_0000;
      if (i == 1) s.meta = 40'h00_0008_0100;
      write_surface(i, s);
    end
    // The entry is visible three cycles after its broadcast
    repeat (3) @(posedge clk);
    for (int n = 0; n < 3000; n++) begin
      int i;
      logic [39:0] addr;
      i = $urandom_range(15, 0);
      case ($urandom_range(
          5, 0
      ))
        0: addr = surf[i].base;
        1: addr = surf[i].base - 1;
        2: addr = 40'(longint'(surf[i].base) + longint'(surf[i].pitch) * surf[i].height * 256 - 1);
        3: addr = 40'(longint'(surf[i].base) + longint'(surf[i].pitch) * surf[i].height * 256);
        4: addr = {8'($urandom_range(255, 0)), 32'($urandom())};
        default:
        addr = 40'(longint'(surf[i].base) +
                            ((longint'($urandom()) * 7) % (longint'(surf[i].pitch) * surf[i].height * 256)));
      endcase
      check_lookup(addr);
    end
    $display("lookup: 3000 lookups against 16 surfaces");
  endtask

  // ===========================================================================
  // Directed cases
  // ===========================================================================

  task automatic test_hit_miss_merge();
    line_t line;
    line = make_line(3, 100);
    issue(OP_READ, line, 5);
    issue(OP_WRITE, line, 6, 4'h7);
    issue(OP_READ, line, 6);
    issue(OP_CLEAR, make_line(4, 100), 0);
    issue(OP_READ, line, 100);
    wait_quiet();
    if (reads_of[line] != 1) $fatal(1, "merge: %0d reads of one line", reads_of[line]);
    if (reads_of.exists(make_line(4, 100))) $fatal(1, "CLEAR_LINE miss read memory");
    issue(OP_READ, line, 6);
    issue(OP_READ, make_line(4, 100), 9);
    wait_quiet();
    if (reads_of[line] != 1) $fatal(1, "hit: line read again");
    $display("hit: %0d cycles from acceptance to response", hit_latency);
    $display("hit, miss and merging: one memory read, CLEAR_LINE miss without a read");
  endtask

  task automatic test_seventeen_misses();
    int start;
    first_fill_cycle = -1;
    rd_max_open = 0;
    start = accepted;
    for (int i = 0; i < 17; i++) issue(OP_READ, make_line(i + 8, 200 + i), i);
    while (accepted < start + 16) @(posedge clk);
    while (accepted < start + 17) @(posedge clk);
    if ((first_fill_cycle < 0) || (accept_cycle < first_fill_cycle)) begin
      $fatal(1, "17 misses: the 17th was accepted at %0d, first fill at %0d", accept_cycle,
             first_fill_cycle);
    end
    wait_quiet();
    if (rd_max_open > 16) $fatal(1, "17 misses: %0d reads open", rd_max_open);
    $display("17 misses: 16 reads open at most, the 17th accepted after the first fill");
  endtask

  task automatic test_eviction();
    // Six dirty lines in one 4-way set
    for (int i = 0; i < 6; i++) begin
      issue(OP_WRITE, make_line(30, 300 + i), i, 4'(i + 3));
      issue(OP_CLEAR, make_line(31, 300 + i), 0);
      issue(OP_WRITE, make_line(31, 300 + i), 127, 4'(i));
    end
    wait_quiet();
    for (int i = 0; i < 6; i++) begin
      issue(OP_READ, make_line(30, 300 + i), i);
      issue(OP_READ, make_line(31, 300 + i), 127);
      issue(OP_READ, make_line(31, 300 + i), 1);
    end
    wait_quiet();
    if (!writes_of.exists(make_line(30, 300))) $fatal(1, "eviction: dirty victim not written back");
    flush_and_compare("eviction");
    $display("eviction: dirty victims written back, memory matches after flush");
  endtask

  task automatic test_clear_meets_fill();
    line_t line;
    line = make_line(40, 400);
    issue(OP_READ, line, 3);
    issue(OP_WRITE, line, 4, 4'h6);
    issue(OP_CLEAR, line, 0);
    issue(OP_READ, line, 3);
    issue(OP_READ, line, 4);
    issue(OP_WRITE, line, 5, 4'h2);
    issue(OP_READ, line, 5);
    wait_quiet();
    issue(OP_READ, line, 9);
    wait_quiet();
    flush_and_compare("clear meets fill");
    $display("CLEAR_LINE meeting a pending fill supersedes the fill data");
  endtask

  // Operations issued back to back are all accepted long before the fill
  // is due, so every one of them is parked on the read that fails
  task automatic failed_read(line_t line, int fails);
    fail_next[line]  = fails;
    fail_known[line] = '0;
  endtask

  task automatic test_failed_fill();
    line_t  line;
    image_t image;
    invalidate_all();

    // Parked READs only: nothing is installed, the next READ reads memory
    line = make_line(43, 430);
    failed_read(line, 1);
    issue(OP_READ, line, 1);
    issue(OP_READ, line, 90);
    wait_quiet();
    fail_known.delete(line);
    if (reads_of[line] != 1) $fatal(1, "failed fill: %0d reads with no code written", reads_of[line]);
    issue(OP_READ, line, 1);
    issue(OP_READ, line, 2);
    wait_quiet();
    if (reads_of[line] != 2) $fatal(1, "failed fill: line not read again, %0d reads", reads_of[line]);

    // A parked WRITE is kept, the line is read again and merged under it
    line = make_line(44, 440);
    failed_read(line, 1);
    issue(OP_READ, line, 1);
    issue(OP_WRITE, line, 2, 4'h5);
    issue(OP_READ, line, 2);
    issue(OP_READ, line, 3);
    wait_quiet();
    fail_known.delete(line);
    issue(OP_READ, line, 3);
    issue(OP_READ, line, 2);
    issue(OP_READ, line, 64);
    wait_quiet();
    if (reads_of[line] != 2) $fatal(1, "failed fill: %0d reads of the written line", reads_of[line]);
    flush_and_compare("failed fill, parked write");

    // A poisoned word from memory
    line = make_line(45, 450);
    poison_next[line] = 8'b0000_0100;
    image = mem_get(line);
    image[2*64+:64] = {16{POISON}};
    logical[line] = image;
    issue(OP_READ, line, 32);
    issue(OP_READ, line, 33);
    issue(OP_READ, line, 0);
    wait_quiet();
    invalidate_all();
    $display("failed fill: parked READs return POISON, parked WRITEs merged with memory's codes");
  endtask

  // Waits for a line's reads to reach a count, false after the limit
  task automatic wait_reads(line_t line, int count, int limit, output bit reached);
    reached = 1'b0;
    for (int i = 0; (i < limit) && !reached; i++) begin
      @(posedge clk);
      reached = reads_of.exists(line) && (reads_of[line] >= count);
    end
  endtask

  // Failed replays answer unknown codes with the error flag. A written
  // code and a written POISON code are answered as codes.
  task automatic test_code_unknown();
    line_t line;
    int errors;
    invalidate_all();
    line = make_line(48, 480);
    failed_read(line, 1);
    errors = err_responses;
    issue(OP_READ, line, 7);
    issue(OP_WRITE, line, 8, 4'h4);
    issue(OP_WRITE, line, 9, POISON);
    issue(OP_READ, line, 8);
    issue(OP_READ, line, 9);
    issue(OP_READ, line, 10);
    wait_quiet();
    if (err_responses - errors != 2) begin
      check_failed("code_unknown.count", $sformatf(
                   "%0d unknown codes answered, expected 2", err_responses - errors));
    end

    // The re-read merges memory's codes under the written ones
    fail_known.delete(line);
    issue(OP_READ, line, 7);
    issue(OP_READ, line, 8);
    issue(OP_READ, line, 9);
    issue(OP_READ, line, 10);
    wait_quiet();
    if (reads_of[line] != 2) begin
      check_failed("code_unknown.reads", $sformatf("%0d reads of the line", reads_of[line]));
    end
    flush_and_compare("code unknown");
    $display("code unknown: failed replays flag unknown codes, written codes answered");
  endtask

  // Operations that reach the tracker during its re-read are merged when
  // the re-read succeeds
  task automatic test_reread_merges();
    line_t line;
    bit reached;
    invalidate_all();
    line = make_line(49, 490);
    failed_read(line, 1);
    issue(OP_WRITE, line, 20, 4'hC);
    issue(OP_READ, line, 21);
    wait_reads(line, 2, 3000, reached);
    if (!reached) check_failed("reread_merges.reread", "the written line was not read again");
    fail_known.delete(line);
    issue(OP_READ, line, 20);
    issue(OP_WRITE, line, 22, 4'h3);
    issue(OP_READ, line, 21);
    issue(OP_READ, line, 22);
    wait_quiet();
    if (reads_of[line] != 2) begin
      check_failed("reread_merges.reads", $sformatf("%0d reads of the line", reads_of[line]));
    end
    flush_and_compare("re-read merges");
    $display("re-read merges: the codes written around a failed read reach memory");
  endtask

  // Every read of the line fails while a WRITE waits: two reads, the line
  // reported lost, the waiting operations completed after the report, and
  // a FLUSH started meanwhile ends with the error
  task automatic test_lost_line();
    line_t line;
    bit reached;
    bit stuck;
    invalidate_all();
    line = make_line(47, 470);
    failed_read(line, 1000);
    lost_expected[line] = 1'b1;
    stuck = 1'b0;

    // Parked on the first read
    issue(OP_READ, line, 1);
    issue(OP_WRITE, line, 2, 4'h9);
    issue(OP_READ, line, 2);
    issue(OP_READ, line, 3);
    wait_reads(line, 2, 3000, reached);
    if (!reached) check_failed("lost_line.reread", "the written line was not read again");

    // Parked on the re-read, answered after the report
    @(negedge clk);
    lost_ready = 1'b0;
    lost_mode[line] = 1'b1;
    issue(OP_READ, line, 2);
    issue(OP_WRITE, line, 4, 4'h1);
    issue(OP_READ, line, 4);
    issue(OP_CLEAR, line, 0);
    issue(OP_READ, line, 5);
    while ((op_q.size() != 0) || code_valid) @(posedge clk);

    for (int i = 0; (i < 3000) && !lost_valid; i++) @(posedge clk);
    if (!lost_valid) begin
      check_failed("lost_line.report", "no lost line reported");
    end else if (lost_line !== {line, 6'd0}) begin
      check_failed("lost_line.address", $sformatf("lost line %h, expected %h", lost_line, {
                   line, 6'd0}));
    end
    fork
      maint(`THB_META_MAINT_FLUSH);
    join_none
    repeat (40) @(posedge clk);
    if (!tb_maint_busy) check_failed("lost_line.flush_waits", "FLUSH ended before the report");
    @(negedge clk);
    lost_ready = 1'b1;
    for (int i = 0; (i < 6000) && tb_maint_busy; i++) @(posedge clk);
    if (tb_maint_busy) begin
      check_failed("lost_line.flush_ends", "FLUSH not done 6000 cycles after the report");
      stuck = 1'b1;
    end else if (!maint_err_seen) begin
      check_failed("lost_line.flush_err", "FLUSH done without the error");
    end
    if (reads_of[line] > 2) begin
      check_failed("lost_line.reads", $sformatf("%0d reads of the line", reads_of[line]));
    end
    if (stuck) run_verdict();

    wait_quiet();
    if (reads_of[line] != 2) begin
      check_failed("lost_line.reads", $sformatf("%0d reads of the line", reads_of[line]));
    end
    if (!lost_count.exists(line) || (lost_count[line] != 1)) begin
      check_failed("lost_line.report", "the line was not reported lost exactly once");
    end
    if (writes_of.exists(line)) check_failed("lost_line.no_write", "the lost line was written");

    // Memory answers again and still holds its own codes
    fail_next.delete(line);
    fail_known.delete(line);
    lost_mode.delete(line);
    lost_expected.delete(line);
    logical.delete(line);
    issue(OP_READ, line, 2);
    issue(OP_READ, line, 4);
    wait_quiet();
    flush_and_compare("lost line");
    if (maint_err_seen) check_failed("lost_line.next_flush", "the next FLUSH kept the error");
    $display("lost line: two reads, reported, waiting operations completed, FLUSH ended with error");
  endtask

  task automatic test_ecc();
    line_t line;
    int way;
    int row;
    image_t image;
    invalidate_all();
    evt_q.delete();

    // Single-bit data error, corrected and written back
    line = make_line(50, 500);
    issue(OP_READ, line, 0);
    wait_quiet();
    way = find_way(line);
    if (way < 0) $fatal(1, "ecc: line not found in the tag array");
    row = 50 * 4 + way;
    flip_data(row, 1, 13);
    issue(OP_READ, line, 20);
    wait_quiet();
    expect_event(`THB_EVT_META_DATA, 1'b0, line, "single-bit data");
    issue(OP_READ, line, 21);
    wait_quiet();
    if (evt_q.size() != 0) $fatal(1, "single-bit data: not written back");

    // Double-bit data error in a dirty line
    issue(OP_WRITE, line, 40, 4'h3);
    wait_quiet();
    flip_data(row, 3, 2);
    flip_data(row, 3, 70);
    image = logical_get(line);
    image[3*64+:64] = {16{POISON}};
    logical[line] = image;
    issue(OP_READ, line, 50);
    issue(OP_WRITE, line, 51, 4'h2);
    issue(OP_READ, line, 51);
    wait_quiet();
    expect_event(`THB_EVT_META_DATA, 1'b1, line, "double-bit data");

    // Double-bit error met by a write-back
    flip_data(row, 6, 0);
    flip_data(row, 6, 9);
    image = logical_get(line);
    image[6*64+:64] = {16{POISON}};
    logical[line] = image;
    flush_and_compare("double-bit write-back");
    expect_event(`THB_EVT_META_DATA, 1'b1, line, "double-bit write-back");
    if (mem_poison[line] !== 8'b0100_0000) $fatal(1, "write-back poison %b", mem_poison[line]);

    // Single-bit tag error
    line = make_line(52, 520);
    issue(OP_READ, line, 0);
    wait_quiet();
    way = find_way(line);
    flip_tag(52, way, 7);
    issue(OP_READ, line, 1);
    wait_quiet();
    expect_event(`THB_EVT_META_TAG, 1'b0, line, "single-bit tag");
    if (reads_of[line] != 1) $fatal(1, "single-bit tag: line refetched");

    // Double-bit tag error drops the clean line, which is fetched again
    flip_tag(52, way, 3);
    flip_tag(52, way, 30);
    issue(OP_READ, line, 2);
    wait_quiet();
    expect_event(`THB_EVT_META_TAG, 1'b1, line, "double-bit tag");
    if (reads_of[line] != 2) $fatal(1, "double-bit tag: line not fetched again");
    $display("ecc: single-bit errors corrected, double-bit errors poisoned or dropped");
  endtask

  // A corrected tag entry is logged under its own line, whoever reads it
  task automatic test_tag_event_line();
    line_t line;
    line_t other;
    int way;
    int reads;
    invalidate_all();
    evt_q.delete();
    line  = make_line(54, 540);
    other = make_line(54, 541);
    issue(OP_READ, line, 0);
    issue(OP_READ, other, 0);
    wait_quiet();
    way = find_way(line);
    if ((way < 0) || (find_way(other) < 0)) $fatal(1, "tag event line: lines not resident");
    reads = reads_of[line];

    // Found by an access to another line of the set
    flip_tag(54, way, 9);
    issue(OP_READ, other, 1);
    wait_quiet();
    expect_event(`THB_EVT_META_TAG, 1'b0, line, "tag single-bit met by another line");
    issue(OP_READ, line, 1);
    wait_quiet();
    if (evt_q.size() != 0) $fatal(1, "tag event line: entry not written back");
    if (reads_of[line] != reads) $fatal(1, "tag event line: corrected line refetched");

    // Found by the flush walk, which carries only the set
    flip_tag(54, way, 21);
    flush_and_compare("tag event line walk");
    expect_event(`THB_EVT_META_TAG, 1'b0, line, "tag single-bit met by the flush walk");
    issue(OP_READ, line, 2);
    wait_quiet();
    if (reads_of[line] != reads) $fatal(1, "tag event line: line refetched after the walk");
    $display("tag event line: a corrected entry is logged under its own line");
  endtask

  task automatic test_flush_invalidate();
    for (int i = 0; i < 40; i++) begin
      issue(OP_WRITE, make_line(i, 600 + i % 3), $urandom_range(127, 0), 4'($urandom()));
    end
    flush_and_compare("flush");
    // The lines stay, clean
    for (int i = 0; i < 40; i++) issue(OP_READ, make_line(i, 600 + i % 3), $urandom_range(127, 0));
    wait_quiet();
    // Invalidate drops dirty data
    for (int i = 0; i < 10; i++) issue(OP_WRITE, make_line(i, 600), 0, 4'hA);
    invalidate_all();
    for (int i = 0; i < 10; i++) issue(OP_READ, make_line(i, 600), 0);
    wait_quiet();
    $display("flush keeps the lines clean, invalidate drops dirty lines");
  endtask

  // A failed write-back of the FLUSH walk is reported with its done
  task automatic test_flush_write_fails();
    line_t failed;
    for (int i = 0; i < 6; i++) issue(OP_WRITE, make_line(50 + i, 700), i, 4'(i + 1));
    failed = make_line(52, 700);
    wb_fail_next[failed] = 1'b1;
    wait_quiet();
    maint(`THB_META_MAINT_FLUSH);
    wait_quiet();
    if (wb_fail_next.exists(failed)) $fatal(1, "flush write fails: the line was not written back");
    if (!maint_err_seen) $fatal(1, "flush write fails: done without error");
    if (mem_get(failed) !== default_image(failed))
      $fatal(1, "flush write fails: memory changed by the failed write");
    for (int i = 0; i < 6; i++) begin
      if ((i != 2) && (mem_get(make_line(50 + i, 700)) !== logical[make_line(50 + i, 700)]))
        $fatal(1, "flush write fails: line %0d not in memory", i);
    end
    // The cache holds the failed line clean, so the model drops it
    invalidate_all();
    if (maint_err_seen) $fatal(1, "flush write fails: error on invalidate");
    // The next command starts without the error
    issue(OP_WRITE, make_line(50, 700), 9, 4'h2);
    flush_and_compare("flush after a failed write");
    if (maint_err_seen) $fatal(1, "flush write fails: error kept by the next command");
    $display("flush: a failed write-back is reported with done, the next command is clean");
  endtask

  task automatic test_first_cycle();
    gap_max = 0;
    reset_dut(3, 1'b1);
    issue(OP_READ, make_line(60, 700), 7);
    while (init_cycle < 0) @(posedge clk);
    repeat (2) @(posedge clk);
    if (accept_cycle != init_cycle) begin
      $fatal(1, "first cycle: accepted at %0d, init done at %0d", accept_cycle, init_cycle);
    end
    if (init_cycle - reset_cycle > 1024)
      $fatal(1, "init took %0d cycles", init_cycle - reset_cycle);
    wait_quiet();
    gap_max = 1;
    $display("first cycle after init_done: accepted, init walk over random tags");
  endtask

  // ===========================================================================
  // Random phase
  // ===========================================================================

  bit flipped_word[int];
  bit flipped_tag [int];

  task automatic random_phase(int ops, bit with_reset);
    line_t pool[48];
    int corrected;
    int rd_start;
    int wb_start;
    for (int i = 0; i < 48; i++) pool[i] = make_line(12 + (i % 6) * 7, 900 + i / 6);
    gap_max   = 2;
    corrected = 0;
    rd_start = rd_total;
    wb_start = wb_total;
    for (int n = 0; n < ops; n++) begin
      int kind;
      line_t line;
      line = pool[$urandom_range(47, 0)];
      kind = $urandom_range(99, 0);
      if (kind < 50) issue(OP_READ, line, $urandom_range(127, 0));
      else if (kind < 94) issue(OP_WRITE, line, $urandom_range(127, 0), 4'($urandom()));
      else issue(OP_CLEAR, line, 0);
      if ($urandom_range(99, 0) == 0) begin
        int row;
        int word;
        row  = $urandom_range(255, 0);
        word = $urandom_range(7, 0);
        if (!flipped_word.exists(row * 8 + word)) begin
          flipped_word[row*8+word] = 1'b1;
          flip_data(row, word, $urandom_range(71, 0));
        end
      end
      if ($urandom_range(199, 0) == 0) begin
        int entry;
        entry = $urandom_range(255, 0);
        if (!flipped_tag.exists(entry)) begin
          flipped_tag[entry] = 1'b1;
          flip_tag(entry / 4, entry % 4, $urandom_range(36, 0));
        end
      end
      if ($urandom_range(999, 0) == 0) begin
        fork
          maint(`THB_META_MAINT_FLUSH);
        join_none
      end
      if (with_reset && (n == ops / 2)) begin
        repeat ($urandom_range(40, 0)) @(posedge clk);
        reset_dut(4);
        while (!init_done) @(posedge clk);
      end
      while (op_q.size() > 8) @(posedge clk);
      while (evt_q.size() != 0) begin
        logic [`THB_EVT_W-1:0] e;
        e = evt_q.pop_front();
        if (e[`THB_EVT_SEV]) $fatal(1, "random: uncorrected event %h", e);
        corrected++;
      end
    end
    wait fork;
    flush_and_compare("random");
    $display("random: %0d operations, %0d line reads, %0d write-backs, %0d corrected events", ops,
             rd_total - rd_start, wb_total - wb_start, corrected);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    accepted = 0;
    accept_cycle = -1;
    reads_open = 0;
    fills_open = 0;
    first_fill_cycle = -1;
    rd_max_open = 0;
    hit_latency = 1000;
    rd_total = 0;
    wb_total = 0;
    reset_cycle = 0;
    init_cycle = -1;
    tb_maint_busy = 1'b0;
    gap_max = 1;
    resp_ready_pct = 70;
    rd_ready_pct = 70;
    wb_ready_pct = 70;
    code_valid = 1'b0;
    code_cur = '{op: 2'd0, line: '0, nibble: '0, value: '0, tag: '0};
    look_valid = 1'b0;
    look_addr = '0;
    surf_wr_valid = 1'b0;
    surf_wr_index = '0;
    surf_wr_data = '0;
    maint_valid = 1'b0;
    maint_op = '0;
    lost_ready = 1'b1;
    err_responses = 0;
    fill_valid = 1'b0;
    wb_done_valid = 1'b0;
    wb_done_err = 1'b0;
    for (int i = 0; i < TAGS; i++) tag_busy[i] = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    while (!init_done) @(posedge clk);

    test_lookup();
    test_hit_miss_merge();
    test_seventeen_misses();
    test_eviction();
    test_clear_meets_fill();
    test_failed_fill();
    test_code_unknown();
    test_reread_merges();
    test_lost_line();
    test_ecc();
    test_tag_event_line();
    test_flush_invalidate();
    test_flush_write_fails();
    random_phase(RANDOM_OPS / 2, 1'b0);
    test_first_cycle();
    random_phase(RANDOM_OPS / 2, 1'b1);
    run_verdict();
  end

endmodule
