// =============================================================================
// thb_axi_mem.sv
// AXI memory model with atomics, poison and faults
// =============================================================================
//
// Bytes never written read back as pattern_byte(address). A write changes
// memory when its last beat is accepted, unless it is answered with an error,
// and a read takes its data when each beat leaves. Every queue and knob is
// cleared by rst_n except the memory contents and the injection rules.
//
// An AXI5 atomic is performed when its write beat is accepted. AtomicLoad,
// AtomicSwap and AtomicCompare queue their old value on R under the AW ID,
// and every atomic also gets a B response. Only little-endian single-beat
// atomics are modelled.

module thb_axi_mem #(
    parameter int ADDR_W         = 40,
    parameter int DATA_W         = 512,
    parameter int ID_W           = 8,
    parameter int READ_LATENCY   = 192,
    parameter int WRITE_LATENCY  = 96,
    parameter int LATENCY_JITTER = 8,
    parameter int MAX_READS      = 256,
    parameter int MAX_WRITES     = 256
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [     ID_W-1:0] s_axi_awid,
    input  logic [   ADDR_W-1:0] s_axi_awaddr,
    input  logic [          7:0] s_axi_awlen,
    input  logic [          2:0] s_axi_awsize,
    input  logic [          1:0] s_axi_awburst,
    input  logic [          5:0] s_axi_awatop,
    input  logic                 s_axi_awvalid,
    output logic                 s_axi_awready,
    input  logic [   DATA_W-1:0] s_axi_wdata,
    input  logic [ DATA_W/8-1:0] s_axi_wstrb,
    input  logic                 s_axi_wlast,
    input  logic [DATA_W/64-1:0] s_axi_wpoison,
    input  logic                 s_axi_wvalid,
    output logic                 s_axi_wready,
    output logic [     ID_W-1:0] s_axi_bid,
    output logic [          1:0] s_axi_bresp,
    output logic                 s_axi_bvalid,
    input  logic                 s_axi_bready,
    input  logic [     ID_W-1:0] s_axi_arid,
    input  logic [   ADDR_W-1:0] s_axi_araddr,
    input  logic [          7:0] s_axi_arlen,
    input  logic [          2:0] s_axi_arsize,
    input  logic [          1:0] s_axi_arburst,
    input  logic                 s_axi_arvalid,
    output logic                 s_axi_arready,
    output logic [     ID_W-1:0] s_axi_rid,
    output logic [   DATA_W-1:0] s_axi_rdata,
    output logic [          1:0] s_axi_rresp,
    output logic                 s_axi_rlast,
    output logic [DATA_W/64-1:0] s_axi_rpoison,
    output logic                 s_axi_rvalid,
    input  logic                 s_axi_rready
);

  // ===========================================================================
  // Types and state
  // ===========================================================================

  localparam int BYTES = DATA_W / 8;
  localparam int GRANULES = DATA_W / 64;
  localparam int LINE_LSB = 7;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] BURST_WRAP = 2'b10;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam longint HELD_DUE = 64'h7FFF_FFFF_FFFF_FFFF;

  // AWATOP fields
  localparam logic [1:0] ATOP_STORE = 2'b01;
  localparam logic [1:0] ATOP_LOAD = 2'b10;
  localparam logic [5:0] ATOP_SWAP = 6'b110000;
  localparam logic [5:0] ATOP_COMPARE = 6'b110001;
  localparam logic [2:0] ATOP_ADD = 3'd0;
  localparam logic [2:0] ATOP_CLR = 3'd1;
  localparam logic [2:0] ATOP_EOR = 3'd2;
  localparam logic [2:0] ATOP_SET = 3'd3;
  localparam logic [2:0] ATOP_SMAX = 3'd4;
  localparam logic [2:0] ATOP_SMIN = 3'd5;
  localparam logic [2:0] ATOP_UMAX = 3'd6;
  localparam logic [2:0] ATOP_UMIN = 3'd7;

  typedef logic [ADDR_W-1:0] addr_t;

  typedef struct {
    logic [ID_W-1:0] id;
    addr_t           addr;
    int              len;
    int              size;
    longint          due;
    int              beat;
    logic [1:0]      resp;
    logic [5:0]      atop;
    bit              preset;
    bit              early;
    bit              held;
    logic [DATA_W-1:0]   data;
    logic [GRANULES-1:0] poison;
  } burst_t;

  typedef struct {
    logic [DATA_W-1:0]   data;
    logic [BYTES-1:0]    strb;
    logic [GRANULES-1:0] poison;
    logic                last;
  } wbeat_t;

  typedef struct {
    addr_t line;
    bit    is_write;
    int    count;
    logic [1:0] resp;
    int    cycles;
    bit    early;
  } rule_t;

  logic   [7:0] memory                        [addr_t];
  bit           poison_memory                 [addr_t];

  burst_t       read_q                        [     $];
  burst_t       aw_q                          [     $];
  wbeat_t       w_q                           [     $];
  burst_t       b_q                           [     $];
  rule_t        error_rules                   [     $];
  rule_t        stall_rules                   [     $];
  addr_t        hold_lines                    [     $];
  bit           stall_early = 1'b0;
  logic   [7:0] early_bytes                   [addr_t];
  bit           early_poison                  [addr_t];

  int           ar_ready_pct = 100;
  int           aw_ready_pct = 100;
  int           w_ready_pct = 100;
  int           r_valid_pct = 100;
  int           b_valid_pct = 100;
  int           read_latency = READ_LATENCY;
  int           write_latency = WRITE_LATENCY;
  int           jitter = LATENCY_JITTER;
  bit           reorder = 1'b1;
  bit           interleave = 1'b1;
  bit           hold_ar = 1'b0;
  bit           hold_aw = 1'b0;
  bit           hold_w = 1'b0;
  bit           hold_r = 1'b0;
  bit           hold_b = 1'b0;

  longint       cycle = 0;
  int           current_read = -1;
  int           reads_in_flight = 0;
  int           max_reads_in_flight = 0;
  longint       read_beats = 0;
  longint       write_beats = 0;
  longint       reads_done = 0;
  longint       writes_done = 0;
  longint       read_errors = 0;
  longint       write_errors = 0;
  longint       atomics_done = 0;
  int           atomic_parts                  [1<<ID_W];

  // Byte traced on every write and read beat, for debugging
  addr_t        trace_addr = '1;

  // ===========================================================================
  // Tasks and functions
  // ===========================================================================

  function automatic logic [7:0] pattern_byte(addr_t addr);
    logic [31:0] mix;
    mix = addr[31:0] * 32'h9E37_79B1 ^ {24'd0, addr[39:32]};
    return mix[23:16] ^ mix[7:0];
  endfunction

  function automatic void backdoor_write(addr_t addr, logic [7:0] value);
    memory[addr] = value;
  endfunction

  function automatic logic [7:0] backdoor_read(addr_t addr);
    return memory.exists(addr) ? memory[addr] : pattern_byte(addr);
  endfunction

  function automatic void backdoor_set_poison(addr_t addr, bit value);
    poison_memory[addr>>3] = value;
  endfunction

  function automatic bit backdoor_get_poison(addr_t addr);
    return poison_memory.exists(addr >> 3) ? poison_memory[addr>>3] : 1'b0;
  endfunction

  task automatic set_backpressure(int ar, int aw, int w, int r, int b);
    ar_ready_pct = ar;
    aw_ready_pct = aw;
    w_ready_pct  = w;
    r_valid_pct  = r;
    b_valid_pct  = b;
  endtask

  task automatic set_latency(int read, int write, int jitter_cycles);
    read_latency  = read;
    write_latency = write;
    jitter        = jitter_cycles;
  endtask

  task automatic set_order(bit any_order, bit interleave_beats);
    reorder    = any_order;
    interleave = interleave_beats;
  endtask

  task automatic hold_channel(string name, bit hold);
    case (name)
      "ar": hold_ar = hold;
      "aw": hold_aw = hold;
      "w": hold_w = hold;
      "r": hold_r = hold;
      "b": hold_b = hold;
      default: $fatal(1, "thb_axi_mem: unknown channel %s", name);
    endcase
  endtask

  task automatic inject_error(addr_t addr, bit is_write, int count, logic [1:0] resp);
    rule_t rule;
    rule.line = addr >> LINE_LSB;
    rule.is_write = is_write;
    rule.count = count;
    rule.resp = resp;
    rule.cycles = 0;
    rule.early = 1'b0;
    error_rules.push_back(rule);
  endtask

  task automatic inject_stall(addr_t addr, bit is_write, int count, int cycles);
    rule_t rule;
    rule.line = addr >> LINE_LSB;
    rule.is_write = is_write;
    rule.count = count;
    rule.resp = RESP_OKAY;
    rule.cycles = cycles;
    rule.early = 1'b0;
    stall_rules.push_back(rule);
  endtask

  // A stalled read whose data is taken when its address is accepted, as a
  // memory that performs the read at once and answers late
  task automatic inject_stall_early(addr_t addr, int count, int cycles);
    rule_t rule;
    rule.line = addr >> LINE_LSB;
    rule.is_write = 1'b0;
    rule.count = count;
    rule.resp = RESP_OKAY;
    rule.cycles = cycles;
    rule.early = 1'b1;
    stall_rules.push_back(rule);
  endtask

  // Every read of the line waits at the R channel until it is released, with
  // no time limit
  task automatic hold_read(addr_t addr);
    hold_lines.push_back(addr >> LINE_LSB);
  endtask

  task automatic release_read(addr_t addr);
    addr_t kept[$];
    rule_t rule;
    foreach (hold_lines[i]) if (hold_lines[i] != (addr >> LINE_LSB)) kept.push_back(hold_lines[i]);
    hold_lines = kept;
    rule.line = addr >> LINE_LSB;
    rule.is_write = 1'b0;
    foreach (read_q[i]) begin
      if (read_q[i].held &&
          touches(rule, read_q[i].addr, read_q[i].len, read_q[i].size, 1'b0)) begin
        read_q[i].held = 1'b0;
        read_q[i].due  = cycle + read_latency + $urandom_range(jitter);
      end
    end
  endtask

  task automatic clear_injections();
    error_rules.delete();
    stall_rules.delete();
    hold_lines.delete();
    early_bytes.delete();
    early_poison.delete();
  endtask

  // ===========================================================================
  // Internals
  // ===========================================================================

  function automatic bit chance(int percent);
    return ($urandom_range(99) < percent);
  endfunction

  // A rule matches a burst that touches its line
  function automatic bit touches(rule_t rule, addr_t addr, int len, int size, bit is_write);
    addr_t first;
    addr_t last;
    first = addr >> LINE_LSB;
    last  = (((addr >> size) << size) + addr_t'((len + 1) << size) - 1) >> LINE_LSB;
    return (rule.is_write == is_write) && (rule.line >= first) && (rule.line <= last);
  endfunction

  function automatic logic [1:0] take_error(addr_t addr, int len, int size, bit is_write);
    foreach (error_rules[i]) begin
      if ((error_rules[i].count > 0) && touches(error_rules[i], addr, len, size, is_write)) begin
        error_rules[i].count--;
        return error_rules[i].resp;
      end
    end
    return RESP_OKAY;
  endfunction

  function automatic int take_stall(addr_t addr, int len, int size, bit is_write);
    stall_early = 1'b0;
    foreach (stall_rules[i]) begin
      if ((stall_rules[i].count > 0) && touches(stall_rules[i], addr, len, size, is_write)) begin
        stall_rules[i].count--;
        stall_early = stall_rules[i].early;
        return stall_rules[i].cycles;
      end
    end
    return 0;
  endfunction

  // Address of a beat of an INCR burst
  function automatic addr_t beat_addr(addr_t addr, int size, int beat);
    addr_t aligned;
    aligned = (addr >> size) << size;
    return (beat == 0) ? addr : aligned + addr_t'(beat << size);
  endfunction

  // First and last byte lane of a beat
  function automatic void beat_lanes(addr_t addr, int size, int beat, output int first,
                                     output int last);
    addr_t start;
    start = beat_addr(addr, size, beat);
    first = int'(start % BYTES);
    last  = int'(((start >> size) << size) % BYTES) + (1 << size) - 1;
  endfunction

  // Any due burst that is the oldest of its ID, or only the oldest burst
  function automatic int pick_read();
    bit seen[1<<ID_W];
    int candidates[$];
    if (!reorder) begin
      return ((read_q.size() > 0) && (read_q[0].due <= cycle)) ? 0 : -1;
    end
    foreach (read_q[i]) begin
      if (!seen[read_q[i].id]) begin
        seen[read_q[i].id] = 1'b1;
        if (read_q[i].due <= cycle) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic int pick_write_response();
    int candidates[$];
    foreach (b_q[i]) begin
      if (b_q[i].due <= cycle) begin
        candidates.push_back(i);
        if (!reorder) break;
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  // ===========================================================================
  // Atomics
  // ===========================================================================

  function automatic logic [63:0] atomic_result(logic [5:0] atop, int bytes, logic [63:0] old,
                                                logic [63:0] operand, logic [63:0] compare);
    logic [63:0] keep;
    logic [63:0] result;
    longint signed_old;
    longint signed_operand;
    keep = (bytes == 8) ? '1 : 64'h0000_0000_FFFF_FFFF;
    signed_old = (bytes == 8) ? longint'(old) : longint'(int'(old[31:0]));
    signed_operand = (bytes == 8) ? longint'(operand) : longint'(int'(operand[31:0]));
    if (atop == ATOP_SWAP) return operand & keep;
    if (atop == ATOP_COMPARE) return ((old == compare) ? operand : old) & keep;
    case (atop[2:0])
      ATOP_ADD:  result = old + operand;
      ATOP_CLR:  result = old & ~operand;
      ATOP_EOR:  result = old ^ operand;
      ATOP_SET:  result = old | operand;
      ATOP_SMAX: result = (signed_operand > signed_old) ? operand : old;
      ATOP_SMIN: result = (signed_operand < signed_old) ? operand : old;
      ATOP_UMAX: result = (operand > old) ? operand : old;
      default:   result = (operand < old) ? operand : old;
    endcase
    return result & keep;
  endfunction

  // AXI5 sends an AtomicCompare whose compare value is the upper half of its
  // pair as one beat of a WRAP burst, the only WRAP burst allowed
  function automatic bit upper_compare(logic [1:0] burst, logic [5:0] atop, logic [7:0] len,
                                       logic [2:0] size, logic [39:0] addr);
    longint bytes;
    bytes = longint'(1) << size;
    return (burst == BURST_WRAP) && (atop == ATOP_COMPARE) && (len == 0) &&
        ((longint'(addr) % bytes) == (bytes / 2));
  endfunction

  // The compare value sits at the lanes of AWADDR and the swap value in the
  // other half of the outbound data
  task automatic perform_atomic(burst_t aw, wbeat_t beat);
    int out_bytes;
    int bytes;
    int lane;
    int other;
    int granule;
    bit old_poison;
    logic [63:0] old;
    logic [63:0] operand;
    logic [63:0] compare;
    logic [63:0] result;
    burst_t reply;
    out_bytes = 1 << aw.size;
    bytes = (aw.atop == ATOP_COMPARE) ? out_bytes / 2 : out_bytes;
    lane = int'(aw.addr % BYTES);
    other = (aw.atop == ATOP_COMPARE) ? (lane ^ bytes) : lane;
    granule = lane / 8;
    if ((aw.len != 0) || ((bytes != 4) && (bytes != 8)) || aw.atop[3] ||
        ((aw.addr % bytes) != 0) || ((aw.atop[5:4] == 2'b11) && (aw.atop[3:1] != 3'b000))) begin
      $error("thb_axi_mem: atomic AWATOP %06b len %0d size %0d at %h is not one the block sends",
             aw.atop, aw.len, aw.size, aw.addr);
    end
    for (int i = 0; i < out_bytes; i++) begin
      if (!beat.strb[(aw.addr % BYTES) - (aw.addr % out_bytes) + i]) begin
        $error("thb_axi_mem: atomic at %h without strobe on byte %0d", aw.addr, i);
      end
    end
    old = '0;
    operand = '0;
    compare = '0;
    for (int i = 0; i < bytes; i++) begin
      old[8*i+:8] = backdoor_read(aw.addr + addr_t'(i));
      compare[8*i+:8] = beat.data[8*(lane+i)+:8];
      operand[8*i+:8] = beat.data[8*(other+i)+:8];
    end
    old_poison = backdoor_get_poison(aw.addr);
    result = atomic_result(aw.atop, bytes, old, operand, compare);
    if (aw.resp == RESP_OKAY) begin
      for (int i = 0; i < bytes; i++) memory[aw.addr+addr_t'(i)] = result[8*i+:8];
      poison_memory[aw.addr>>3] = old_poison | beat.poison[granule];
    end
    atomics_done++;

    // Old value on R for every form but AtomicStore
    if (aw.atop[5:4] != ATOP_STORE) begin
      reply = aw;
      reply.len = 0;
      reply.beat = 0;
      reply.preset = 1'b1;
      reply.early = 1'b0;
      reply.held = 1'b0;
      reply.due = cycle + read_latency + $urandom_range(jitter);
      for (int i = 0; i < BYTES; i++) reply.data[8*i+:8] = 8'hEE;
      for (int i = 0; i < bytes; i++) reply.data[8*(lane+i)+:8] = old[8*i+:8];
      reply.poison = '0;
      reply.poison[granule] = old_poison;
      read_q.push_back(reply);
    end
  endtask

  // Apply a complete write and queue its response
  task automatic finish_write();
    burst_t aw;
    wbeat_t beat;
    int first;
    int last;
    addr_t start;
    aw = aw_q.pop_front();
    if (aw.atop != 6'd0) begin
      beat = w_q.pop_front();
      if (!beat.last) $error("thb_axi_mem: atomic at %h without WLAST", aw.addr);
      perform_atomic(aw, beat);
      write_beats++;
      if (aw.resp != RESP_OKAY) write_errors++;
      aw.due = cycle + write_latency + $urandom_range(jitter) + aw.beat;
      b_q.push_back(aw);
      return;
    end
    for (int b = 0; b <= aw.len; b++) begin
      beat = w_q.pop_front();
      if (beat.last != (b == aw.len)) begin
        $error("thb_axi_mem: WLAST on beat %0d of a %0d-beat write to %h", b, aw.len + 1, aw.addr);
      end
      if (aw.resp == RESP_OKAY) begin
        beat_lanes(aw.addr, aw.size, b, first, last);
        start = beat_addr(aw.addr, aw.size, b);
        for (int lane = first; lane <= last; lane++) begin
          if (beat.strb[lane]) begin
            memory[((start>>6)<<6)+addr_t'(lane)] = beat.data[lane*8+:8];
            if (((start >> 6) << 6) + addr_t'(lane) == trace_addr) begin
              $display("[%0d] %m: write id %0h burst %h beat %0d sets %h to %02h", $time, aw.id,
                       aw.addr, b, trace_addr, beat.data[lane*8+:8]);
            end
          end
        end
        for (int g = 0; g < GRANULES; g++) begin
          if (|beat.strb[g*8+:8]) begin
            poison_memory[(((start>>6)<<6)+addr_t'(g*8))>>3] = beat.poison[g];
          end
        end
      end
      write_beats++;
    end
    if (aw.resp != RESP_OKAY) write_errors++;
    aw.due = cycle + write_latency + $urandom_range(jitter) + aw.beat;
    b_q.push_back(aw);
  endtask

  // ===========================================================================
  // Channels
  // ===========================================================================

  always @(posedge clk) begin
    burst_t burst;
    wbeat_t wbeat;
    int index;
    int first;
    int last;
    addr_t start;
    logic [DATA_W-1:0] rdata;
    logic [GRANULES-1:0] rpoison;

    if (!rst_n) begin
      read_q.delete();
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      current_read = -1;
      reads_in_flight = 0;
      foreach (atomic_parts[i]) atomic_parts[i] = 0;
      s_axi_arready <= 1'b0;
      s_axi_awready <= 1'b0;
      s_axi_wready  <= 1'b0;
      s_axi_rvalid  <= 1'b0;
      s_axi_bvalid  <= 1'b0;
    end else begin
      cycle++;

      // Read address
      if (s_axi_arvalid && s_axi_arready) begin
        if (s_axi_arburst != BURST_INCR) $error("thb_axi_mem: AR burst type %0d", s_axi_arburst);
        if ((1 << s_axi_arsize) > BYTES) $error("thb_axi_mem: AR size %0d", s_axi_arsize);
        if (atomic_parts[s_axi_arid] != 0) begin
          $error("thb_axi_mem: AR ID %0h reused while an atomic on it is open", s_axi_arid);
        end
        burst.id = s_axi_arid;
        burst.addr = s_axi_araddr;
        burst.len = s_axi_arlen;
        burst.size = s_axi_arsize;
        burst.beat = 0;
        burst.atop = '0;
        burst.preset = 1'b0;
        burst.resp = take_error(burst.addr, burst.len, burst.size, 1'b0);
        burst.due = cycle + read_latency + $urandom_range(jitter) +
            take_stall(burst.addr, burst.len, burst.size, 1'b0);
        burst.early = stall_early;
        burst.held = 1'b0;
        foreach (hold_lines[i]) begin
          rule_t rule;
          rule.line = hold_lines[i];
          rule.is_write = 1'b0;
          if (touches(rule, burst.addr, burst.len, burst.size, 1'b0)) burst.held = 1'b1;
        end
        if (burst.held) burst.due = HELD_DUE;
        if (burst.early) begin
          for (int b = 0; b <= burst.len; b++) begin
            start = (beat_addr(burst.addr, burst.size, b) >> 6) << 6;
            for (int lane = 0; lane < BYTES; lane++) begin
              early_bytes[start+addr_t'(lane)] = backdoor_read(start + addr_t'(lane));
              early_poison[start+addr_t'(lane)] = backdoor_get_poison(start + addr_t'(lane));
            end
          end
        end
        if (burst.resp != RESP_OKAY) read_errors++;
        read_q.push_back(burst);
      end
      s_axi_arready <= !hold_ar && (read_q.size() < MAX_READS - 1) && chance(ar_ready_pct);

      // Read data
      if (s_axi_rvalid && s_axi_rready) begin
        read_beats++;
        read_q[current_read].beat++;
        if (read_q[current_read].beat > read_q[current_read].len) begin
          if (read_q[current_read].preset) atomic_parts[read_q[current_read].id]--;
          read_q.delete(current_read);
          reads_done++;
          current_read = -1;
        end
        s_axi_rvalid <= 1'b0;
      end
      if (!s_axi_rvalid || s_axi_rready) begin
        if (hold_r) begin
          index = -1;
        end else if (!interleave && (current_read >= 0) && (read_q[current_read].beat != 0)) begin
          index = current_read;
        end else begin
          index = pick_read();
        end
        if ((index >= 0) && chance(r_valid_pct)) begin
          current_read = index;
          burst = read_q[index];
          beat_lanes(burst.addr, burst.size, burst.beat, first, last);
          start = (beat_addr(burst.addr, burst.size, burst.beat) >> 6) << 6;
          for (int lane = 0; lane < BYTES; lane++) begin
            rdata[lane*8+:8] = ((lane >= first) && (lane <= last)) ?
                backdoor_read(start + addr_t'(lane)) : 8'hEE;
            if (burst.early && (lane >= first) && (lane <= last)) begin
              rdata[lane*8+:8] = early_bytes[start+addr_t'(lane)];
            end
          end
          for (int g = 0; g < GRANULES; g++) begin
            rpoison[g] = ((g * 8 + 7 >= first) && (g * 8 <= last)) ?
                backdoor_get_poison(start + addr_t'(g * 8)) : 1'b0;
            if (burst.early && (g * 8 + 7 >= first) && (g * 8 <= last)) begin
              rpoison[g] = early_poison[start+addr_t'(g*8)];
            end
          end
          if (burst.preset) begin
            rdata   = burst.data;
            rpoison = burst.poison;
          end
          if ((trace_addr >> 6) == (start >> 6)) begin
            $display("[%0d] %m: read id %0h burst %h beat %0d returns %02h for %h", $time,
                     burst.id, burst.addr, burst.beat, rdata[8*int'(trace_addr[5:0])+:8], trace_addr);
          end
          s_axi_rdata   <= rdata;
          s_axi_rpoison <= rpoison;
          s_axi_rid     <= burst.id;
          s_axi_rresp   <= burst.resp;
          s_axi_rlast   <= (burst.beat == burst.len);
          s_axi_rvalid  <= 1'b1;
        end
      end
      reads_in_flight = read_q.size();
      if (reads_in_flight > max_reads_in_flight) max_reads_in_flight = reads_in_flight;

      // Write address and data
      if (s_axi_awvalid && s_axi_awready) begin
        if ((s_axi_awburst != BURST_INCR) && !upper_compare(s_axi_awburst, s_axi_awatop, s_axi_awlen,
                                                           s_axi_awsize, s_axi_awaddr)) begin
          $error("thb_axi_mem: AW burst type %0d", s_axi_awburst);
        end
        if (atomic_parts[s_axi_awid] != 0) begin
          $error("thb_axi_mem: AW ID %0h reused while an atomic on it is open", s_axi_awid);
        end
        if (s_axi_awatop != 6'd0) atomic_parts[s_axi_awid] = (s_axi_awatop[5:4] == ATOP_STORE) ? 1 : 2;
        burst.id   = s_axi_awid;
        burst.addr = s_axi_awaddr;
        burst.len  = s_axi_awlen;
        burst.size = s_axi_awsize;
        burst.atop = s_axi_awatop;
        burst.preset = 1'b0;
        burst.early = 1'b0;
        burst.held = 1'b0;
        burst.resp = take_error(burst.addr, burst.len, burst.size, 1'b1);
        burst.beat = take_stall(burst.addr, burst.len, burst.size, 1'b1);
        burst.due  = 0;
        aw_q.push_back(burst);
      end
      if (s_axi_wvalid && s_axi_wready) begin
        wbeat.data   = s_axi_wdata;
        wbeat.strb   = s_axi_wstrb;
        wbeat.poison = s_axi_wpoison;
        wbeat.last   = s_axi_wlast;
        w_q.push_back(wbeat);
      end
      while ((aw_q.size() > 0) && (w_q.size() > aw_q[0].len)) begin
        finish_write();
      end
      s_axi_awready <= !hold_aw && (aw_q.size() + b_q.size() < MAX_WRITES - 1) && chance(
          aw_ready_pct
      );
      s_axi_wready <= !hold_w && (w_q.size() < 4 * MAX_WRITES) && chance(w_ready_pct);

      // Write response
      if (s_axi_bvalid && s_axi_bready) begin
        s_axi_bvalid <= 1'b0;
        writes_done++;
      end
      if (!s_axi_bvalid || s_axi_bready) begin
        index = hold_b ? -1 : pick_write_response();
        if ((index >= 0) && chance(b_valid_pct)) begin
          if (b_q[index].atop != 6'd0) atomic_parts[b_q[index].id]--;
          s_axi_bid    <= b_q[index].id;
          s_axi_bresp  <= b_q[index].resp;
          s_axi_bvalid <= 1'b1;
          b_q.delete(index);
        end
      end
    end
  end

endmodule
