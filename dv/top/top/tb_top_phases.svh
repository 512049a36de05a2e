// =============================================================================
// tb_top_phases.svh
// Directed, litmus, random and target phases
// =============================================================================

// =============================================================================
// Registers
// =============================================================================

function automatic logic [31:0] reset_value(logic [15:0] addr);
  /*verilator no_inline_task*/
  case (addr)
    16'h0000: return 32'h5448_4232;
    16'h0004: return 32'h0000_0100;
    16'h0100: return 32'd64;
    16'h0104: return 32'd3;
    16'h0108: return 32'h0000_0040;
    default:  return 32'd0;
  endcase
endfunction

task automatic apb_read(logic [15:0] addr, output logic [31:0] data, input bit expect_err = 0);
  /*verilator no_inline_task*/
  bit slverr;
  u_apb.read(addr, data, slverr);
  if (slverr != expect_err) check_fail($sformatf("APB read of %04h: PSLVERR %0d", addr, slverr));
endtask

task automatic apb_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                         input bit expect_err = 0);
  /*verilator no_inline_task*/
  bit slverr;
  u_apb.write(addr, data, strb, slverr);
  if (slverr != expect_err) check_fail($sformatf("APB write of %04h: PSLVERR %0d", addr, slverr));
endtask

task automatic expect_register(logic [15:0] addr, logic [31:0] mask, logic [31:0] value);
  /*verilator no_inline_task*/
  logic [31:0] data;
  apb_read(addr, data);
  if ((data & mask) != (value & mask)) begin
    check_fail($sformatf("register %04h reads %08h, expected %08h under mask %08h", addr, data, value,
                         mask));
  end
endtask

// Reset with random memory state, then an access in the first cycle after it,
// at two client ports or at every one
task automatic reset_block(int low_cycles, bit first_access, bit every_port = 1'b0);
  /*verilator no_inline_task*/
  logic [31:0] data;
  longint released;
  int core_uid;
  int zb_uid;
  int core_uids[CLUSTERS];
  int zb_uids[CLUSTERS];
  int apb_id;
  bit slverr;
  phase = "reset";
  rst_n <= 1'b0;

  // Cleared once reset is seen low, because the ready check at this edge
  // still sees the ports of the traffic before the reset
  @(posedge clk);
  init_seen   = 1'b0;
  first_ready = -1;
  status_zero_edge = -1;
  repeat (low_cycles - 1) @(posedge clk);
  model.reset(stamp());

  // Offered before the release, so each is driven in the first cycle after it
  @(negedge clk);
  if (first_access) begin
    core_uid = core_load(0, 0, AGENT_BASE, MTYPE_AGENT);
    zb_uid   = zb_read(1, 2, AGENT_BASE + 40'h100);
  end
  if (first_access && every_port) begin
    for (int c = 1; c < CLUSTERS; c++) begin
      core_uids[c] = core_load(c, 0, AGENT_BASE + addr_t'(64 * c), MTYPE_AGENT);
    end
    for (int c = 0; c < CLUSTERS; c++) begin
      if (c != 1) zb_uids[c] = zb_read(c, 1, AGENT_BASE + 40'h800 + addr_t'(256 * c));
    end
  end
  apb_id = u_apb.post(1'b0, REG_ID, '0, '0);
  @(posedge clk);
  rst_n <= 1'b1;
  released = cycle;
  u_apb.finish(apb_id, data, slverr);
  if (slverr || (data != 32'h5448_4232)) begin
    check_fail($sformatf("ID reads %08h, PSLVERR %0d, in the first cycle after reset", data, slverr));
  end
  data = '0;
  while (!data[0]) begin
    apb_read(REG_STATUS, data);

    if (!data[0]) last_not_ready_status = cycle;
    if (cycle - released > INIT_LIMIT + 8) begin
      $fatal(1, "STATUS.INIT_DONE not set %0d cycles after reset", cycle - released);
    end
  end
  init_seen = 1'b1;
  $display("[%0d] INIT_DONE read %0d cycles after reset", cycle, cycle - released);

  // PRDATA may be taken in the setup phase, one cycle before the access edge
  if ((first_ready >= 0) && (first_ready < status_zero_edge - 1)) begin
    check_fail($sformatf(
               "a client port was ready at cycle %0d (%s), STATUS.INIT_DONE still read 0 at %0d",
               first_ready, first_ready_port, status_zero_edge));
  end
  if (first_access) begin
    core_wait(0, core_uid);
    zb_wait(1, zb_uid);
  end
  if (first_access && every_port) begin
    for (int c = 1; c < CLUSTERS; c++) core_wait(c, core_uids[c]);
    for (int c = 0; c < CLUSTERS; c++) if (c != 1) zb_wait(c, zb_uids[c]);
  end
  last_progress = cycle;
endtask

task automatic check_registers();
  /*verilator no_inline_task*/
  logic [31:0] data;
  logic [15:0] plain[$];
  phase = "registers";
  plain = '{
      16'h0000,
      16'h0004,
      16'h0100,
      16'h0104,
      16'h0108,
      16'h010C,
      16'h0200,
      16'h0204,
      16'h0208,
      16'h020C,
      16'h0210,
      16'h0214,
      16'h0300,
      16'h0304,
      16'h0308,
      16'h030C,
      16'h0310,
      16'h0314,
      16'h0318,
      16'h0320,
      16'h0324,
      16'h0328,
      16'h032C
  };
  foreach (plain[i]) expect_register(plain[i], 32'hFFFF_FFFF, reset_value(plain[i]));
  expect_register(REG_STATUS, 32'hFFFF_FFFF, 32'h1);
  for (int s = 0; s < 4; s++) begin
    expect_register(16'h0400 + 16'(s * 256), 32'hFFFF_FFFF, 0);
    for (int i = 0; i < 16; i++) begin
      expect_register(16'h0480 + 16'(s * 256 + 8 * i), 32'hFFFF_FFFF, 0);
      expect_register(16'h0484 + 16'(s * 256 + 8 * i), 32'hFFFF_FFFF, 0);
    end
  end
  for (int n = 0; n < 16; n++) begin
    for (int r = 0; r < 7; r++) expect_register(16'h1000 + 16'(n * 32 + 4 * r), 32'hFFFF_FFFF, 0);
  end

  // Unmapped addresses, read-only and reserved bits, strobes
  apb_read(16'h000C, data, 1);
  apb_read(16'h0FFC, data, 1);
  apb_write(16'h0110, 32'hFFFF_FFFF, 4'hF, 1);
  apb_write(REG_ID, 32'h0, 4'hF);
  expect_register(REG_ID, 32'hFFFF_FFFF, 32'h5448_4232);
  apb_write(REG_WCB_IDLE, 32'hFFFF_FFFF);
  expect_register(REG_WCB_IDLE, 32'hFFFF_FFFF, 32'h0000_FFFF);
  apb_write(REG_WCB_IDLE, 32'h0000_0000, 4'b0010);
  expect_register(REG_WCB_IDLE, 32'hFFFF_FFFF, 32'h0000_00FF);
  apb_write(REG_WCB_IDLE, 32'd64);
  apb_write(16'h0104, 32'hFFFF_FFFF);
  expect_register(16'h0104, 32'hFFFF_FFFF, 32'hF);
  apb_write(16'h0104, 32'd3);
endtask

// =============================================================================
// Addresses
// =============================================================================

function automatic addr_t region_of(int mtype);
  /*verilator no_inline_task*/
  case (mtype)
    MTYPE_AGENT:  return AGENT_BASE;
    MTYPE_SYSTEM: return SYSTEM_BASE;
    default:      return UNCACHED_BASE;
  endcase
endfunction

// Line k of L2 set `set` in slice `slice`, all under CASE_BASE
function automatic addr_t set_line(int slice, int set, int k);
  /*verilator no_inline_task*/
  addr_t a;
  a = CASE_BASE + (addr_t'(k) << 19) + (addr_t'(set) << 10);
  a[9:8] = 2'(slice) ^ slice_of(a);
  return a;
endfunction

// Line of a given slice near a base
function automatic addr_t line_in_slice(addr_t base, int slice, int k);
  /*verilator no_inline_task*/
  addr_t a;
  a = base + (addr_t'(k) << 10);
  a[9:8] = 2'(slice) ^ slice_of(a & ~addr_t'(40'h300));
  return a;
endfunction

function automatic chunk_t random_chunk();
  /*verilator no_inline_task*/
  chunk_t data;
  for (int i = 0; i < 16; i++) data[32*i+:32] = $urandom;
  return data;
endfunction

function automatic mask_t random_mask();
  /*verilator no_inline_task*/
  mask_t mask;
  case ($urandom_range(
      3
  ))
    0: mask = '1;
    1: mask = {$urandom, $urandom};
    2: mask = mask_t'(64'hFF) << (8 * $urandom_range(7));
    default: mask = '0;
  endcase
  return mask;
endfunction

// Full-line store as two chunk stores
task automatic store_line(int c, int wave, addr_t line, logic [7:0] fill, int mtype);
  /*verilator no_inline_task*/
  chunk_t data;
  for (int i = 0; i < 64; i++) data[8*i+:8] = fill ^ 8'(i);
  void'(core_store(c, wave, line, '1, data, mtype));
  void'(core_store(c, wave, line + 64, '1, data, mtype));
endtask

task automatic load_wait(int c, int wave, addr_t addr, int mtype, output logic [31:0] value,
                         input int scope = SCOPE_AGENT, int sem = 0);
  /*verilator no_inline_task*/
  int uid;
  uid = core_load(c, wave, addr, mtype, scope, sem);
  core_wait(c, uid);
  value = 32'(core_word(c, uid, addr, 4));
endtask

task automatic fence_wait(int c, int wave, int scope, int sem);
  /*verilator no_inline_task*/
  int uid;
  uid = core_fence(c, wave, scope, sem);
  core_wait(c, uid);
endtask

// =============================================================================
// Directed operations at every memory type, scope and semantics
// =============================================================================

task automatic directed_operations();
  /*verilator no_inline_task*/
  int uid;
  phase = "directed";
  for (int mtype = 0; mtype < 3; mtype++) begin
    int c;
    addr_t base;
    c = mtype;
    base = region_of(mtype) + 40'h4_0000;

    for (int scope = 0; scope < 3; scope++) begin
      for (int sem = 0; sem < 4; sem++) fence_wait(c, 1, scope, sem);
    end

    void'(core_load(c, 0, base, mtype));
    void'(core_store(c, 0, base, random_mask(), random_chunk(), mtype));
    void'(core_store(c, 0, base, '0, random_chunk(), mtype));
    void'(core_load(c, 0, base, mtype));
    for (int scope = 0; scope < 3; scope++) begin
      for (int sem = 0; sem < 4; sem++) begin
        uid = core_store(c, 2, base + 40'h80, random_mask(), random_chunk(), mtype, scope, sem);
        core_wait(c, uid);
        uid = core_load(c, 2, base + 40'h80, mtype, scope, sem);
        core_wait(c, uid);
      end
    end

    wait_all_idle();
  end
endtask

// Atomics performed in the L2, every opcode at both sizes
task automatic directed_atomics();
  /*verilator no_inline_task*/
  int uid;
  phase = "directed atomics";
  for (int mtype = 0; mtype < 2; mtype++) begin
    int c;
    addr_t base;
    c = mtype;
    base = region_of(mtype) + 40'h4_0100;
    for (int op = 0; op < 16; op++) begin
      for (int size = 0; size < 2; size++) begin
        for (int scope = 0; scope < 2; scope++) begin
          addr_t a;
          a = base + addr_t'(8 * (op % 8));
          uid = core_atomic(c, 3, a, op, size, {$urandom, $urandom}, {$urandom, $urandom}, mtype,
                            scope, $urandom_range(3));
          core_wait(c, uid);
          if ((op > 9) != core_err(c, uid)) begin
            $fatal(1, "atomic op %0d error %0d", op, core_err(c, uid));
          end
        end
      end
    end
    wait_all_idle();
  end
endtask

// =============================================================================
// Memory model atomics and poison
// =============================================================================

// One beat on the spare memory; the read beat, if any, is returned
task automatic spare_write(logic [7:0] id, addr_t addr, int size, logic [5:0] atop, chunk_t data,
                           mask_t strb, logic [7:0] poison, bit expect_read,
                           output chunk_t rdata, output logic [7:0] rpoison);
  /*verilator no_inline_task*/
  bit b_seen;
  bit r_seen;
  int waited;
  @(negedge clk);
  spare_awid    = id;
  spare_awaddr  = addr;
  spare_awsize  = 3'(size);
  spare_awatop  = atop;
  spare_awvalid = 1'b1;
  spare_wdata   = data;
  spare_wstrb   = strb;
  spare_wpoison = poison;
  spare_wvalid  = 1'b1;
  b_seen = 1'b0;
  r_seen = 1'b0;
  waited = 0;
  while (spare_awvalid || spare_wvalid || !b_seen || (expect_read && !r_seen) || (waited < 400)) begin
    @(posedge clk);
    if (spare_awvalid && spare_awready) spare_awvalid <= 1'b0;
    if (spare_wvalid && spare_wready) spare_wvalid <= 1'b0;
    if (spare_bvalid) begin
      if ((spare_bid != id) || (spare_bresp != 2'b00) || b_seen) begin
        $fatal(1, "spare memory: B id %0h resp %0d for atomic %06b", spare_bid, spare_bresp, atop);
      end
      b_seen = 1'b1;
    end
    if (spare_rvalid) begin
      if (!expect_read || r_seen || (spare_rid != id) || !spare_rlast || (spare_rresp != 2'b00)) begin
        $fatal(1, "spare memory: unexpected R id %0h last %0d for atomic %06b", spare_rid,
               spare_rlast, atop);
      end
      rdata   = spare_rdata;
      rpoison = spare_rpoison;
      r_seen  = 1'b1;
    end
    waited++;
    if (waited > 2000) $fatal(1, "spare memory: atomic %06b at %010h never completed", atop, addr);
  end
endtask

// AXI5 form of a cluster opcode, and the operand the block would send with it
function automatic logic [5:0] atop_of(int op, bit store_form, ref logic [63:0] operand);
  /*verilator no_inline_task*/
  logic [5:0] atop;
  atop = store_form ? 6'b010000 : 6'b100000;
  case (op)
    AMO_ADD:  atop[2:0] = 3'd0;
    AMO_AND: begin
      atop[2:0] = 3'd1;
      operand = ~operand;
    end
    AMO_XOR:  atop[2:0] = 3'd2;
    AMO_OR:   atop[2:0] = 3'd3;
    AMO_SMAX: atop[2:0] = 3'd4;
    AMO_SMIN: atop[2:0] = 3'd5;
    AMO_UMAX: atop[2:0] = 3'd6;
    AMO_UMIN: atop[2:0] = 3'd7;
    AMO_SWAP: atop = 6'b110000;
    default:  atop = 6'b110001;
  endcase
  return atop;
endfunction

// Every AXI5 atomic form at both sizes on the spare memory, against the
// reference model's own atomic arithmetic, then poison through plain writes
task automatic memory_model_atomics();
  /*verilator no_inline_task*/
  int checked;
  phase = "memory model atomics";
  checked = 0;
  for (int op = 0; op < 10; op++) begin
    for (int size = 0; size < 2; size++) begin
      for (int form = 0; form < 2; form++) begin
        addr_t a;
        int bytes;
        int lane;
        logic [63:0] operand;
        logic [63:0] compare;
        logic [63:0] old;
        logic [63:0] expected;
        logic [63:0] got;
        logic [5:0] atop;
        chunk_t data;
        mask_t strb;
        chunk_t rdata;
        logic [7:0] rpoison;
        logic [7:0] wpoison;
        bit old_poison;
        bit store_form;
        int out_bytes;
        store_form = (form == 1);
        if (store_form && (op >= AMO_SWAP)) continue;
        bytes = size ? 8 : 4;
        a = 40'h00_0800_0000 + addr_t'(256 * checked) + addr_t'(bytes * $urandom_range(64 / bytes - 1));
        lane = int'(a[5:0]);
        operand = {$urandom, $urandom};
        compare = {$urandom, $urandom};
        old = '0;
        for (int i = 0; i < bytes; i++) old[8*i+:8] = u_spare_mem.backdoor_read(a + addr_t'(i));
        if ((op == AMO_CAS) && $urandom_range(1)) compare = old;
        if (size == 0) begin
          operand[63:32] = '0;
          compare[63:32] = '0;
        end
        expected = amo_apply(op, size, old, operand, compare);
        old_poison = 1'(($urandom_range(3) == 0));
        u_spare_mem.backdoor_set_poison(a, old_poison);
        atop = atop_of(op, store_form, operand);
        data = random_chunk();
        strb = '0;
        out_bytes = (op == AMO_CAS) ? 2 * bytes : bytes;
        for (int i = 0; i < out_bytes; i++) strb[lane-(lane%out_bytes)+i] = 1'b1;
        for (int i = 0; i < bytes; i++) begin
          if (op == AMO_CAS) begin
            data[8*(lane+i)+:8] = compare[8*i+:8];
            data[8*((lane^bytes)+i)+:8] = operand[8*i+:8];
          end else begin
            data[8*(lane+i)+:8] = operand[8*i+:8];
          end
        end
        wpoison = 8'($urandom);
        spare_write(8'(checked), a, $clog2(out_bytes), atop, data, strb, wpoison, !store_form, rdata,
                    rpoison);
        got = '0;
        for (int i = 0; i < bytes; i++) got[8*i+:8] = u_spare_mem.backdoor_read(a + addr_t'(i));
        if (got != expected) begin
          $fatal(1, "memory atomic %06b size %0d at %010h: %h then %h, expected %h", atop, bytes, a,
                 old, got, expected);
        end
        if (!store_form) begin
          for (int i = 0; i < bytes; i++) begin
            if (rdata[8*(lane+i)+:8] != old[8*i+:8]) begin
              $fatal(1, "memory atomic %06b at %010h returned %h, old value %h", atop, a,
                     rdata[8*lane+:64], old);
            end
          end
          if (rpoison[lane/8] != old_poison) $fatal(1, "memory atomic %06b: RPOISON wrong", atop);
        end
        if (u_spare_mem.backdoor_get_poison(a) != (old_poison | wpoison[lane/8])) begin
          $fatal(1, "memory atomic %06b: stored poison wrong", atop);
        end
        checked++;
      end
    end
  end

  // Poison of a plain write comes back per 64-bit granule
  for (int k = 0; k < 4; k++) begin
    addr_t a;
    chunk_t rdata;
    logic [7:0] rpoison;
    logic [7:0] wpoison;
    a = 40'h00_0810_0000 + addr_t'(64 * k);
    wpoison = 8'($urandom);
    spare_write(8'h80, a, 6, 6'd0, random_chunk(), '1, wpoison, 1'b0, rdata, rpoison);
    @(negedge clk);
    spare_arid    = 8'h81;
    spare_araddr  = a;
    spare_arvalid = 1'b1;
    do @(posedge clk); while (!spare_arready);
    spare_arvalid <= 1'b0;
    do @(posedge clk); while (!spare_rvalid);
    if (spare_rpoison != wpoison) begin
      $fatal(1, "spare memory: RPOISON %02h after WPOISON %02h", spare_rpoison, wpoison);
    end
  end
  $display("[%0d] memory model: %0d atomics and 4 poisoned writes checked", cycle, checked);
endtask

// Atomics sent to memory as AXI5 atomics: every opcode and a counter
task automatic memory_atomics();
  /*verilator no_inline_task*/
  int uid;
  int uids[$];
  logic [63:0] olds[$];
  addr_t counter;
  phase = "memory atomics";
  for (int mtype = 1; mtype < 3; mtype++) begin
    addr_t base;
    base = region_of(mtype) + 40'h5_0000;
    for (int op = 0; op < 10; op++) begin
      for (int size = 0; size < 2; size++) begin
        uid = core_atomic(
            mtype,
            4,
            base + addr_t'(8 * op),
            op,
            size,
            {
              $urandom, $urandom
            },
            {
              $urandom, $urandom
            },
            mtype,
            (mtype == MTYPE_UNCACHED) ? (op + size) % 3 : SCOPE_SYSTEM,
            $urandom_range(
                3)
        );
        core_wait(mtype, uid);
      end
    end
    counter = base + 40'h400;
    atomic_counter(counter, mtype, SCOPE_SYSTEM, 16);
  end
endtask

// =============================================================================
// Review cases
// =============================================================================

// Dirty victim re-read while its write-back waits for its response
task automatic case_victim_rereads(int slice, int set);
  /*verilator no_inline_task*/
  addr_t lines[$];
  logic [31:0] value;
  int port;
  int uid;
  phase = "case victim wbb match";
  port  = slice;
  for (int k = 0; k < 18; k++) lines.push_back(set_line(slice, set, k));
  store_line(0, 0, lines[0], 8'hC0, MTYPE_AGENT);
  store_line(1, 0, lines[1], 8'hA1, MTYPE_AGENT);
  settle(SCOPE_AGENT);
  mem_hold(port, "b", 1'b1);
  for (int k = 2; k < 18; k++) void'(core_load(0, 1 + k % 8, lines[k], MTYPE_AGENT));
  wait_all_idle();
  fence_wait(1, 0, SCOPE_AGENT, 1);
  uid = core_load(1, 0, lines[0], MTYPE_AGENT);
  wait_cycles(200);
  mem_hold(port, "b", 1'b0);
  core_wait(1, uid);
  load_wait(1, 0, lines[1], MTYPE_AGENT, value);
  wait_all_idle();
endtask

// A load merging into a no-install MSHR must see its own store
task automatic case_noinstall_merge(int delay);
  /*verilator no_inline_task*/
  addr_t x;
  int uid;
  logic [31:0] value;
  phase = "case no-install merge";
  x = line_in_slice(CASE_BASE + 40'h10_0000, 1, delay);
  mem_stall(x, 1'b0, 1, 50 + delay);
  void'(core_load(0, 1, x, MTYPE_AGENT));
  wait_cycles(delay % 4);
  void'(core_store_word(0, 0, x, 32'h1, 4, MTYPE_AGENT));
  load_wait(0, 0, x, MTYPE_AGENT, value);
  if (value != 32'h1)
    $fatal(1, "no-install merge: wavefront 0 read %0h after its store of 1", value);
  wait_all_idle();
endtask

// Release waits for an atomic whose fill is delayed
task automatic case_release_atomic(int delay);
  /*verilator no_inline_task*/
  addr_t x;
  addr_t f;
  int uid;
  int tries;
  logic [31:0] value;
  phase = "case release atomic";
  x = line_in_slice(CASE_BASE + 40'h20_0000, 0, delay);
  f = line_in_slice(CASE_BASE + 40'h20_0000, 3, delay);
  mem_stall(x, 1'b0, 1, 100 + delay);
  void'(core_atomic(0, 0, x, AMO_SWAP, 0, 32'h1, 0, MTYPE_AGENT, SCOPE_AGENT, 0));
  uid   = core_store_word(0, 0, f, 32'h1, 4, MTYPE_AGENT, SCOPE_AGENT, 2);
  value = 0;
  tries = 0;
  while ((value != 32'h1) && (tries < 200)) begin
    load_wait(1, 0, f, MTYPE_AGENT, value, SCOPE_AGENT, 1);
    tries++;
  end
  if (value != 32'h1) check_fail("release atomic: the flag never read 1 after its release");
  load_wait(1, 0, x, MTYPE_AGENT, value);
  wait_all_idle();
endtask

// Agent release sends the WCB entries of every wavefront
task automatic case_release_other_wave();
  /*verilator no_inline_task*/
  addr_t x;
  addr_t f;
  logic [31:0] value;
  int uid;
  phase = "case release other wave";
  apb_write(REG_WCB_IDLE, 32'hFFFF);
  x = line_in_slice(CASE_BASE + 40'h30_0000, 2, 0);
  f = line_in_slice(CASE_BASE + 40'h30_0000, 1, 0);
  void'(core_store_word(0, 0, x, 32'h1, 4, MTYPE_AGENT));
  fence_wait(0, 0, SCOPE_WG, 2);
  fence_wait(0, 1, SCOPE_WG, 1);
  uid   = core_store_word(0, 1, f, 32'h1, 4, MTYPE_AGENT, SCOPE_AGENT, 2);
  core_wait(0, uid);

  // Without an acquire the reader's L1 may keep the old flag for ever
  value = 0;
  for (int tries = 0; (value != 32'h1) && (tries < 200); tries++) begin
    load_wait(1, 0, f, MTYPE_AGENT, value, SCOPE_AGENT, 1);
  end
  if (value != 32'h1) check_fail("release other wave: the flag never read 1 after its release");
  fence_wait(1, 0, SCOPE_AGENT, 1);
  load_wait(1, 0, x, MTYPE_AGENT, value);
  apb_write(REG_WCB_IDLE, 32'd64);
  wait_all_idle();
endtask

// System acquire, with a load of another wavefront near it
task automatic case_acquire_flip(int offset);
  /*verilator no_inline_task*/
  addr_t x;
  addr_t f;
  logic [31:0] value;
  int acquire;
  phase = "case acquire flip order";
  x = line_in_slice(SYSTEM_BASE + 40'h10_0000, 0, offset);
  f = line_in_slice(SYSTEM_BASE + 40'h10_0000, 2, offset);
  load_wait(0, 0, x, MTYPE_SYSTEM, value);
  host_write_word(x, 32'h1);
  host_write_word(f, 32'h1);
  load_wait(1, 0, f, MTYPE_SYSTEM, value, SCOPE_SYSTEM);
  acquire = core_fence(1, 0, SCOPE_SYSTEM, 1);
  wait_cycles(offset);
  void'(core_load(1, 1, x, MTYPE_SYSTEM));
  core_wait(1, acquire);
  load_wait(1, 0, x, MTYPE_SYSTEM, value);
  wait_all_idle();
endtask

// Fill from an older system generation leaves nothing valid. The memory model
// reads its data when the beat leaves, so the held fill returns the host's
// new value; the case still checks the ordering around two flips.
task automatic case_old_generation(int offset);
  /*verilator no_inline_task*/
  addr_t x;
  addr_t f;
  logic [31:0] value;
  phase = "case old generation fill";
  x = line_in_slice(SYSTEM_BASE + 40'h20_0000, 1, offset);
  f = line_in_slice(SYSTEM_BASE + 40'h20_0000, 3, offset);
  mem_stall(x, 1'b0, 1, 300);
  void'(core_load(1, 1, x, MTYPE_SYSTEM));
  wait_cycles(20);
  host_write_word(x, 32'h1);
  host_write_word(f, 32'h1);
  fence_wait(0, 0, SCOPE_SYSTEM, 1);
  wait_all_idle();
  load_wait(1, 0, f, MTYPE_SYSTEM, value, SCOPE_SYSTEM);
  fence_wait(1, 0, SCOPE_SYSTEM, 1);
  load_wait(1, 0, x, MTYPE_SYSTEM, value);
  wait_all_idle();
endtask

// Fill merges the full-line store that joined its tracker
task automatic case_fill_merge();
  /*verilator no_inline_task*/
  addr_t a;
  logic [31:0] value;
  phase = "case fill merge";
  a = line_in_slice(CASE_BASE + 40'h40_0000, 2, 0);
  void'(core_load(0, 0, a, MTYPE_AGENT));
  store_line(0, 1, a, 8'hA0, MTYPE_AGENT);
  fence_wait(0, 1, SCOPE_AGENT, 2);
  fence_wait(1, 0, SCOPE_AGENT, 1);
  load_wait(1, 0, a, MTYPE_AGENT, value);
  load_wait(1, 0, a, MTYPE_AGENT, value);
  wait_all_idle();
endtask

// Seventeen misses to one set: the last parks and everything completes
task automatic case_no_way(int slice, int set, bit store_behind);
  /*verilator no_inline_task*/
  addr_t lines[$];
  int uid;
  logic [31:0] value;
  phase = store_behind ? "case park behind" : "case no way parks";
  for (int k = 0; k < 17; k++) lines.push_back(set_line(slice, set, 40 + k));
  mem_hold(slice, "r", 1'b1);
  for (int k = 0; k < 16; k++) void'(core_load(0, k, lines[k], MTYPE_AGENT));
  wait_cycles(2);
  uid = core_load(1, 0, lines[16], MTYPE_AGENT);
  if (store_behind) store_line(1, 0, lines[16], 8'hC1, MTYPE_AGENT);
  wait_cycles(40);
  mem_hold(slice, "r", 1'b0);
  core_wait(1, uid);
  value = 32'(core_word(1, uid, lines[16], 4));
  if (store_behind && (value != {model.initial_of(
          lines[16] + 3
      ), model.initial_of(
          lines[16] + 2
      ), model.initial_of(
          lines[16] + 1
      ), model.initial_of(
          lines[16]
      )})) begin
    $fatal(1, "park behind: the parked load of C returned %08h, its own later store's value",
           value);
  end
  wait_all_idle();
endtask

// Uncached load, then a store to the same line in the next cycle
task automatic case_uncached_read_visible();
  /*verilator no_inline_task*/
  addr_t u;
  int uid;
  phase = "case uncached read visible";
  u = line_in_slice(UNCACHED_BASE + 40'h10_0000, 0, 0);
  mem_stall(u, 1'b0, 1, 200);
  uid = core_load(0, 0, u, MTYPE_UNCACHED);
  void'(core_store_word(0, 0, u, 32'hC0DE_0001, 4, MTYPE_UNCACHED));
  core_wait(0, uid);
  wait_all_idle();
endtask

// Uncached store, then a load while the write response is held
task automatic case_uncached_write_match();
  /*verilator no_inline_task*/
  addr_t u;
  logic [31:0] value;
  phase = "case uncached write wbb match";
  u = line_in_slice(UNCACHED_BASE + 40'h20_0000, 1, 0);
  mem_hold(1, "b", 1'b1);
  void'(core_store_word(0, 0, u, 32'hC0DE_0002, 4, MTYPE_UNCACHED));
  fork
    begin
      wait_cycles(300);
      mem_hold(1, "b", 1'b0);
    end
    load_wait(0, 0, u, MTYPE_UNCACHED, value);
  join
  if (value != 32'hC0DE_0002) $fatal(1, "uncached load after own store read %08h", value);
  wait_all_idle();
endtask

// System release against an agent atomic on one line. Either order is
// allowed, and the final value must match the old value the atomic returned.
task automatic case_release_atomic_race(int mtype, int offset);
  /*verilator no_inline_task*/
  addr_t x;
  int atomic_uid;
  int release_uid;
  logic [31:0] old;
  logic [31:0] value;
  logic [31:0] stored;
  phase = "case system release against agent atomic";
  x = line_in_slice((mtype == MTYPE_SYSTEM) ? SYSTEM_BASE + 40'h30_0000 : CASE_BASE + 40'h50_0000,
                    offset % 4, offset);
  stored = 32'h100 + 32'(offset);
  void'(core_store_word(0, 0, x, 32'h10, 4, mtype, SCOPE_SYSTEM, 2));
  wait_all_idle();

  atomic_uid = core_atomic(0, 1, x, AMO_ADD, 0, 64'h1, 64'h0, mtype, SCOPE_AGENT, 0);
  wait_cycles(offset);
  release_uid = core_store_word(1, 0, x, stored, 4, mtype, SCOPE_SYSTEM, 2);
  core_wait(0, atomic_uid);
  core_wait(1, release_uid);
  old = 32'(core_word(0, atomic_uid, x, 4));

  fence_wait(2, 0, SCOPE_SYSTEM, 1);
  load_wait(2, 0, x, mtype, value, SCOPE_SYSTEM, 1);
  if (!(((old == 32'h10) && (value == stored)) || ((old == stored) && (value == stored + 32'h1)))) begin
    check_fail($sformatf("release against atomic at %010h: atomic read %08h, line reads %08h",
                         x, old, value));
  end
  wait_all_idle();
endtask

task automatic case_release_atomic_race_sweep();
  /*verilator no_inline_task*/
  for (int mtype = 0; mtype < 2; mtype++) begin
    for (int offset = 0; offset < 6; offset++) case_release_atomic_race(mtype, offset);
  end
endtask

task automatic case_release_atomic_sweep();
  /*verilator no_inline_task*/
  for (int d = 0; d < 3; d++) case_release_atomic(d);
endtask

task automatic review_cases();
  /*verilator no_inline_task*/
  case_victim_rereads(2, 37);
  for (int d = 0; d < 4; d++) case_noinstall_merge(d);
  case_release_other_wave();
  for (int o = 0; o < 4; o++) case_acquire_flip(o);
  case_old_generation(0);
  case_fill_merge();
  case_no_way(3, 101, 1'b0);
  case_no_way(1, 202, 1'b1);
  case_uncached_read_visible();
  case_uncached_write_match();
endtask

// =============================================================================
// Litmus patterns
// =============================================================================

// With +litmus_delays every client and memory port idles at random
bit litmus_delays;

function automatic void litmus_knobs(int c, int idle_pct);
  /*verilator no_inline_task*/
  if (litmus_delays) core_knobs(c, $urandom_range(60), 30 + $urandom_range(70));
  else core_knobs(c, $urandom_range(idle_pct), 100);
endfunction

task automatic litmus_port_delays();
  /*verilator no_inline_task*/
  for (int c = 0; c < CLUSTERS; c++) begin
    core_knobs(c, $urandom_range(60), 30 + $urandom_range(70));
    zb_knobs(c, $urandom_range(60), $urandom_range(60), 30 + $urandom_range(70));
  end
  mem_backpressure(40 + $urandom_range(60), 40 + $urandom_range(60), 40 + $urandom_range(60),
                   40 + $urandom_range(60), 40 + $urandom_range(60));
  mem_latency(20 + $urandom_range(200), 10 + $urandom_range(100), 16);
endtask

// Writer stores data then store-releases the flag; reader spins with
// load-acquires on the flag, then loads the data. The model bounds the data.
task automatic litmus_mp(int scope, int mtype, int round);
  /*verilator no_inline_task*/
  int writer;
  int reader;
  addr_t data;
  addr_t flag;
  logic [31:0] value;
  int tries;
  writer = $urandom_range(CLUSTERS - 1);
  reader = (writer + 1 + $urandom_range(CLUSTERS - 2)) % CLUSTERS;
  data = line_in_slice(LITMUS_BASE + addr_t'(mtype) * 40'h100_0000, round % 4, 2 * round);
  flag = line_in_slice(LITMUS_BASE + addr_t'(mtype) * 40'h100_0000, (round + 1) % 4, 2 * round + 1);
  litmus_knobs(writer, 60);
  litmus_knobs(reader, 60);
  void'(core_store_word(writer, 5, data, 32'h100 + 32'(round), 4, mtype));
  wait_cycles($urandom_range(20));
  void'(core_store_word(writer, 5, flag, 32'(round + 1), 4, mtype, scope, 2));
  tries = 0;
  value = 0;
  while ((value != 32'(round + 1)) && (tries < 100)) begin
    load_wait(reader, 9, flag, mtype, value, scope, 1);
    tries++;
  end

  // A workgroup acquire leaves the reader's L1 alone, so the flag may stay old
  if ((value != 32'(round + 1)) && (scope != SCOPE_WG)) begin
    check_fail($sformatf("message passing round %0d: the flag never read %0d", round, round + 1));
  end
  load_wait(reader, 9, data, mtype, value, SCOPE_AGENT);
  wait_all_idle();
endtask

// Fenced store buffering between two clusters
task automatic litmus_sb(int scope, int mtype, int round);
  /*verilator no_inline_task*/
  int c0;
  int c1;
  addr_t x;
  addr_t y;
  int l0;
  int l1;
  bit old0;
  bit old1;
  c0 = $urandom_range(CLUSTERS - 1);
  c1 = (c0 + 1 + $urandom_range(CLUSTERS - 2)) % CLUSTERS;
  x  = line_in_slice(LITMUS_BASE + 40'h800_0000 + addr_t'(mtype) * 40'h100_0000, 0, round);
  y  = line_in_slice(LITMUS_BASE + 40'h800_0000 + addr_t'(mtype) * 40'h100_0000, 2, round);
  litmus_knobs(c0, 50);
  litmus_knobs(c1, 50);
  void'(core_store_word(c0, 1, x, 32'h5B00 + 32'(round), 4, mtype));
  void'(core_store_word(c1, 2, y, 32'h5B00 + 32'(round), 4, mtype));
  void'(core_fence(c0, 1, scope, 3));
  void'(core_fence(c1, 2, scope, 3));
  l0 = core_load(c0, 1, y, mtype, SCOPE_AGENT);
  l1 = core_load(c1, 2, x, mtype, SCOPE_AGENT);
  core_wait(c0, l0);
  core_wait(c1, l1);
  old0 = core_word(c0, l0, y, 4) != 32'h5B00 + 32'(round);
  old1 = core_word(c1, l1, x, 4) != 32'h5B00 + 32'(round);
  if (!sb_allowed(scope, 3, scope, 3, old0, old1)) begin
    $fatal(1, "store buffering at scope %0d mtype %0d round %0d: both loads read the old value",
           scope, mtype, round);
  end
  wait_all_idle();
endtask

// Every cluster adds one, many times; the counter and the replies are exact
task automatic atomic_counter(addr_t counter, int mtype, int scope, int per_cluster);
  /*verilator no_inline_task*/
  int uids[CLUSTERS][$];
  logic [63:0] start;
  bit seen[int];
  int total;
  int uid;
  logic [31:0] value;
  load_wait(0, 0, counter, mtype, value, (mtype == MTYPE_AGENT) ? SCOPE_AGENT : SCOPE_SYSTEM);
  start = {32'd0, value};
  for (int k = 0; k < per_cluster; k++) begin
    for (int c = 0; c < CLUSTERS; c++) begin
      uids[c].push_back(core_atomic(
                        c, k % 64, counter, AMO_ADD, 0, 1, 0, mtype, scope, (k % 5 == 0) ? 3 : 0));
    end
  end
  total = CLUSTERS * per_cluster;
  for (int c = 0; c < CLUSTERS; c++) begin
    foreach (uids[c][i]) begin
      int old;
      core_wait(c, uids[c][i]);
      old = int'(core_word(c, uids[c][i], counter, 4) - start[31:0]);
      if ((old < 0) || (old >= total) || seen.exists(old)) begin
        $fatal(1, "counter at %010h: reply %0d repeated or out of range", counter, old);
      end
      seen[old] = 1'b1;
    end
  end
  uid = core_atomic(1, 0, counter, AMO_ADD, 0, 0, 0, mtype, scope, 0);
  core_wait(1, uid);
  if (32'(core_word(1, uid, counter, 4)) != 32'(start + 64'(total))) begin
    $fatal(1, "counter at %010h ends at %0d, expected %0d", counter, core_word(1, uid, counter, 4),
           start + 64'(total));
  end
endtask

task automatic litmus();
  /*verilator no_inline_task*/
  int round;
  int rounds;
  phase = "litmus";
  round = 0;
  // Rounds per scope and memory type, four by default
  if (!$value$plusargs("litmus_rounds=%d", rounds)) rounds = 4;
  litmus_delays = $test$plusargs("litmus_delays");
  for (int scope = 0; scope < 3; scope++) begin
    for (int mtype = 0; mtype < 3; mtype++) begin
      for (int r = 0; r < rounds; r++) begin
        if (litmus_delays) litmus_port_delays();
        litmus_mp(scope, mtype, round);
        litmus_sb(scope, mtype, round);
        round++;
      end
    end
  end

  // Counters need the atomic unit, so they come last
  phase = "litmus counters";
  for (int scope = 0; scope < 3; scope++) begin
    for (int mtype = 0; mtype < 3; mtype++) begin
      if (!litmus_delays && ((mtype == MTYPE_UNCACHED) ||
                             ((mtype == MTYPE_SYSTEM) && (scope == SCOPE_SYSTEM)))) begin
        continue;
      end
      if (litmus_delays) litmus_port_delays();
      atomic_counter(LITMUS_BASE + 40'hC00_0000 + addr_t'((scope * 3 + mtype) * 4096), mtype, scope,
                     8);
    end
  end
  for (int c = 0; c < CLUSTERS; c++) core_knobs(c, 0, 100);
  if (litmus_delays) random_setup(1'b0);
endtask

// =============================================================================
// Random traffic
// =============================================================================

function automatic addr_t random_address(output int mtype);
  /*verilator no_inline_task*/
  int pick;
  pick  = $urandom_range(9);
  mtype = (pick < 5) ? MTYPE_AGENT : ((pick < 8) ? MTYPE_SYSTEM : MTYPE_UNCACHED);
  return region_of(
      mtype
  ) + addr_t'(128 * $urandom_range(
      POOL_LINES - 1
  )) + addr_t'(64 * $urandom_range(
      1
  ));
endfunction

function automatic void random_core_op(int c, bit with_atomics);
  /*verilator no_inline_task*/
  int mtype;
  addr_t a;
  int pick;
  int wave;
  int scope;
  a = random_address(mtype);
  pick = $urandom_range(99);
  wave = $urandom_range(15);
  scope = $urandom_range(2);
  if (pick < 40) begin
    void'(core_load(c, wave, a, mtype, scope, ($urandom_range(9) == 0) ? 1 : 0));
  end else if (pick < 75) begin
    void'(core_store(c, wave, a, random_mask(), random_chunk(), mtype, scope,
                     ($urandom_range(9) == 0) ? 2 : 0));
  end else if ((pick < 87) && with_atomics && (mtype != MTYPE_UNCACHED)) begin
    a = a + addr_t'(8 * $urandom_range(7));
    void'(core_atomic(
        c,
        wave,
        a,
        $urandom_range(
            9
        ),
        $urandom_range(
            1
        ),
        {
          $urandom, $urandom
        },
        {
          $urandom, $urandom
        },
        mtype,
        (mtype == MTYPE_SYSTEM) ? $urandom_range(
            1
        ) : scope,
        $urandom_range(
            3)
    ));
  end else if (pick < 95) begin
    void'(core_fence(c, wave, scope, $urandom_range(3)));
  end else if (mtype != MTYPE_AGENT) begin
    host_write(a + addr_t'($urandom_range(63)), 8'($urandom));
  end
endfunction

function automatic void random_zb_op(int c);
  /*verilator no_inline_task*/
  int size;
  addr_t a;
  block_t data;
  block_mask_t strb;
  size = $urandom_range(3);
  a = AGENT_BASE + addr_t'(256 * $urandom_range(POOL_LINES / 2 - 1)) +
      addr_t'(zb_bytes(size) * $urandom_range(256 / zb_bytes(size) - 1));
  if ($urandom_range(1)) begin
    for (int i = 0; i < 64; i++) data[32*i+:32] = $urandom;
    for (int i = 0; i < 8; i++) strb[32*i+:32] = ($urandom_range(3) == 0) ? $urandom : '1;
    void'(zb_write(c, size, a, data, strb));
  end else begin
    void'(zb_read(c, size, a));
  end
endfunction

task automatic random_setup(bit backpressure);
  /*verilator no_inline_task*/
  for (int c = 0; c < CLUSTERS; c++) begin
    if (backpressure) begin
      core_knobs(c, $urandom_range(50), 30 + $urandom_range(70));
      zb_knobs(c, $urandom_range(60), $urandom_range(60), 30 + $urandom_range(70));
    end else begin
      core_knobs(c, 0, 100);
      zb_knobs(c, 0, 0, 100);
    end
  end
  if (backpressure) begin
    mem_backpressure(40 + $urandom_range(60), 40 + $urandom_range(60), 40 + $urandom_range(60),
                     40 + $urandom_range(60), 40 + $urandom_range(60));
    mem_latency(20 + $urandom_range(200), 10 + $urandom_range(100), 16);
  end else begin
    mem_backpressure(100, 100, 100, 100, 100);
    mem_latency(192, 96, 8);
  end
endtask

// Keeps every queue topped up until each cluster has issued its share
task automatic random_traffic(int per_cluster, bit backpressure, bit with_atomics);
  /*verilator no_inline_task*/
  int issued[CLUSTERS];
  bit more;
  phase = backpressure ? "random with back-pressure" : "random";
  random_setup(backpressure);
  foreach (issued[c]) issued[c] = 0;
  more = 1'b1;
  while (more) begin
    @(posedge clk);
    more = 1'b0;
    for (int c = 0; c < CLUSTERS; c++) begin
      if (issued[c] < per_cluster) begin
        more = 1'b1;
        if (core_queued(c) < 4) begin
          random_core_op(c, with_atomics);
          issued[c]++;
        end
        if ((zb_queued(c) < 2) && ($urandom_range(3) == 0)) random_zb_op(c);
      end
    end
  end
  wait_all_idle();
  random_setup(1'b0);
endtask

// Reset while traffic is in flight, then traffic from the first cycle
task automatic reset_in_traffic();
  /*verilator no_inline_task*/
  int cycles;
  for (int round = 0; round < 3; round++) begin
    phase = "reset in traffic";
    random_setup(1'b1);
    cycles = 100 + $urandom_range(1500);
    repeat (cycles) begin
      @(posedge clk);
      for (int c = 0; c < CLUSTERS; c++) begin
        if (core_queued(c) < 4) random_core_op(c, 1'b0);
        if ((zb_queued(c) < 2) && ($urandom_range(3) == 0)) random_zb_op(c);
      end
    end
    reset_block(1 + $urandom_range(30), 1'b1);
    check_registers();
    random_setup(1'b0);
  end
endtask

// =============================================================================
// Targets
// =============================================================================

// One figure against its target, kept for the verdict at the end of the group
function automatic bit figure(string name, real value, string relation, real target);
  /*verilator no_inline_task*/
  bit met;
  string shown;
  met   = (relation == "<=") ? (value <= target) : (value >= target);
  shown = ((value == real'(longint'(value))) && (target == real'(longint'(target)))) ? $sformatf("%0d target %s %0d", longint'(value),
                                                          relation, longint'(target)) :
      $sformatf("%0.1f target %s %0.1f", value, relation, target);
  if (met) $display("FIGURE %s %s", name, shown);
  else $display("FIGURE %s %s MISSED", name, shown);
  return met;
endfunction

// Largest latency of one load at each slice, from the cycle it is offered
task automatic hit_latency(int first, int second, addr_t base, output longint worst);
  /*verilator no_inline_task*/
  int uid;
  worst = 0;
  for (int slice = 0; slice < 4; slice++) begin
    addr_t a;
    a = line_in_slice(base, slice, 0);
    uid = core_load(first, 0, a, MTYPE_AGENT);
    core_wait(first, uid);
    wait_cycles(50);
    uid = core_load(second, 0, a, MTYPE_AGENT);
    core_wait(second, uid);
    if (core_latency(second, uid) > worst) worst = core_latency(second, uid);
    wait_cycles(50);
  end
endtask

// Every cluster reads a region that its own L1 never held, warmed into the L2
// by another cluster, so every load is an L1 miss and an L2 hit
task automatic stream_regions(int shift, int chunks, output longint bytes, output longint cycles);
  /*verilator no_inline_task*/
  longint bytes_start;
  longint bytes_end;
  longint start;
  wait_all_idle();
  bytes_start = 0;
  for (int c = 0; c < CLUSTERS; c++) bytes_start += core_bytes(c);
  start = cycle;
  for (int k = 0; k < chunks; k++) begin
    for (int c = 0; c < CLUSTERS; c++) begin
      void'(core_load(c, k % 64, STREAM_BASE + addr_t'((c + shift) % CLUSTERS) * 40'h2_0000 +
                      addr_t'(64 * k), MTYPE_AGENT));
    end
  end
  wait_all_idle();
  bytes_end = 0;
  for (int c = 0; c < CLUSTERS; c++) bytes_end += core_bytes(c);
  bytes  = bytes_end - bytes_start;
  cycles = cycle - start;
endtask

task automatic measure_targets();
  /*verilator no_inline_task*/
  addr_t a;
  int uid;
  longint l1_latency;
  longint l2_latency;
  longint bytes;
  longint cycles;
  int missed;
  phase = "targets";
  random_setup(1'b0);
  wait_all_idle();

  // L1 hit
  a   = STREAM_BASE + 40'h400_0000;
  uid = core_load(2, 0, a, MTYPE_AGENT);
  core_wait(2, uid);
  wait_cycles(20);
  uid = core_load(2, 0, a, MTYPE_AGENT);
  core_wait(2, uid);
  l1_latency = core_latency(2, uid);

  // Unloaded L2 hit, from a cluster that never held the line
  hit_latency(3, 4, STREAM_BASE + 40'h400_1000, l2_latency);

  // Warm pass, then the measured pass over 1 MB
  stream_regions(0, 2048, bytes, cycles);
  stream_regions(1, 2048, bytes, cycles);
  if (cycles < 2000) $fatal(1, "bandwidth window of %0d cycles is too short", cycles);
  $display("[%0d] stream: %0d bytes in %0d cycles", cycle, bytes, cycles);

  missed = 0;
  if (!figure("l1_hit_cycles", real'(l1_latency), "<=", real'(L1_HIT_TARGET))) missed++;
  if (!figure("l2_hit_cycles", real'(l2_latency), "<=", real'(L2_HIT_TARGET))) missed++;
  if (!figure("l2_hit_bytes_per_cycle", real'(bytes) / real'(cycles), ">=", BANDWIDTH_TARGET))
    missed++;
  if (missed != 0) $fatal(1, "%0d figures miss their targets", missed);
endtask

// =============================================================================
// Depth back-end traffic
// =============================================================================

function automatic block_t random_block();
  /*verilator no_inline_task*/
  block_t data;
  for (int i = 0; i < 64; i++) data[32*i+:32] = $urandom;
  return data;
endfunction

function automatic block_mask_t random_strobes();
  /*verilator no_inline_task*/
  block_mask_t strb;
  for (int i = 0; i < 8; i++) strb[32*i+:32] = ($urandom_range(2) == 0) ? $urandom : '1;
  return strb;
endfunction

// Sector, chunk, line and block reads and writes outside every surface, with
// cluster stores and loads on the same blocks
task automatic depth_operations();
  /*verilator no_inline_task*/
  int uid;
  int uids[$];
  logic [31:0] value;
  phase = "depth";
  for (int round = 0; round < 16; round++) begin
    addr_t block;
    int writer;
    int reader;
    int c;
    block  = line_in_slice(DEPTH_BASE, round % 4, round);
    writer = round % CLUSTERS;
    reader = (round + 3) % CLUSTERS;
    c      = (round + 5) % CLUSTERS;

    // Whole block, then every smaller size over it
    uid = zb_write(writer, 3, block, random_block(), '1);
    zb_wait(writer, uid);
    for (int size = 0; size < 4; size++) begin
      for (int k = 0; k < 256 / zb_bytes(size); k++) begin
        uids.push_back(zb_read(reader, size, block + addr_t'(k * zb_bytes(size))));
      end
    end
    foreach (uids[i]) zb_wait(reader, uids[i]);
    uids.delete();
    for (int size = 0; size < 3; size++) begin
      int offset;
      offset = zb_bytes(size) * $urandom_range(256 / zb_bytes(size) - 1);
      uids.push_back(zb_write(writer, size, block + addr_t'(offset), random_block(),
                              random_strobes()));
    end
    foreach (uids[i]) zb_wait(writer, uids[i]);
    uids.delete();

    // Cluster loads after an acquire see every acknowledged write
    fence_wait(c, 0, SCOPE_AGENT, 1);
    for (int k = 0; k < 4; k++) uids.push_back(core_load(c, 0, block + addr_t'(64 * k), MTYPE_AGENT));
    foreach (uids[i]) core_wait(c, uids[i]);
    uids.delete();

    // Cluster stores, released, then back-end reads of every size
    void'(core_store(c, 1, block + addr_t'(64 * (round % 4)), random_mask(), random_chunk(),
                     MTYPE_AGENT));
    uid = core_store_word(c, 1, block + 40'hFC, 32'hD000_0000 + 32'(round), 4, MTYPE_AGENT,
                          SCOPE_AGENT, 2);
    core_wait(c, uid);
    for (int size = 0; size < 4; size++) uids.push_back(zb_read(reader, size, block));
    uids.push_back(zb_read(reader, 0, block + 40'hE0));
    foreach (uids[i]) zb_wait(reader, uids[i]);
    uids.delete();

    // Back-end writes racing cluster loads of one block
    uids.push_back(zb_write(writer, 2, block + 40'h80, random_block(), random_strobes()));
    for (int k = 0; k < 4; k++) void'(core_load(reader, 2, block + addr_t'(64 * k), MTYPE_AGENT));
    uids.push_back(zb_write(reader, 1, block, random_block(), random_strobes()));
    foreach (uids[i]) zb_wait((i == 0) ? writer : reader, uids[i]);
    uids.delete();
    wait_all_idle();
  end
endtask

// =============================================================================
// Read-back image
// =============================================================================

// Every touched byte, read after a release and an acquire on every cluster,
// must hold a write that no other write is known to follow. Bytes written
// through to memory are also compared in memory.
task automatic readback_image();
  /*verilator no_inline_task*/
  addr_t known[$];
  addr_t chunks[$];
  bit seen[addr_t];
  int uids[$];
  int owners[$];
  int compared;
  phase = "read-back image";
  random_setup(1'b0);
  settle(SCOPE_SYSTEM);
  settle(SCOPE_SYSTEM);
  model.known_addresses(known);
  compared = 0;
  foreach (known[i]) begin
    addr_t chunk;
    chunk = (known[i] >> 6) << 6;
    if (!seen.exists(chunk)) begin
      seen[chunk] = 1'b1;
      chunks.push_back(chunk);
    end
    if (chunk_mtype.exists(chunk >> 6) && (chunk_mtype[chunk>>6] != MTYPE_AGENT)) begin
      void'(model.final_check(known[i], mem_read(known[i])));
      compared++;
    end
  end
  foreach (chunks[i]) begin
    int c;
    int mtype;
    c = i % CLUSTERS;
    mtype = chunk_mtype.exists(chunks[i] >> 6) ? chunk_mtype[chunks[i]>>6] : MTYPE_AGENT;
    uids.push_back(core_load(c, 0, chunks[i], mtype));
    owners.push_back(c);
  end
  foreach (uids[i]) core_wait(owners[i], uids[i]);
  model.drain();
  foreach (uids[i]) begin
    chunk_t data;
    data = core_chunk(owners[i], uids[i]);
    for (int b = 0; b < 64; b++) begin
      addr_t a;
      a = chunks[i] + addr_t'(b);
      if (model.hist.exists(a)) void'(model.final_check(a, data[8*b+:8]));
    end
  end
  $display("read-back image: %0d chunks read, %0d bytes compared in memory", chunks.size(),
           compared);
  wait_cycles(2);
endtask

// =============================================================================
// Final memory image
// =============================================================================

task automatic final_image();
  /*verilator no_inline_task*/
  logic [31:0] data;
  longint start;
  longint flush_stamp;
  addr_t known[$];
  phase = "final image";
  settle(SCOPE_SYSTEM);
  start = cycle;
  flush_stamp = stamp();
  apb_write(REG_MAINT_CMD, 32'h8000_0003);
  data = '0;
  while (!data[1]) begin
    apb_read(REG_MAINT_STATUS, data);
    if (cycle - start > 400_000) $fatal(1, "flush all not done after %0d cycles", cycle - start);
    last_progress = cycle;
  end
  model.flush_done(flush_stamp, stamp());
  expect_register(REG_IRQ_STATUS, 32'h8, 32'h8);
  apb_write(REG_MAINT_STATUS, 32'h2);
  apb_write(REG_IRQ_STATUS, 32'h8);
  expect_register(REG_IRQ_STATUS, 32'h8, 32'h0);
  model.drain();
  model.known_addresses(known);
  foreach (known[i]) void'(model.final_check(known[i], mem_read(known[i])));
  $display("final image: %0d bytes compared", known.size());
  @(posedge clk);
endtask

// =============================================================================
// Cover points
// =============================================================================

function automatic int cover_count(string name);
  return model.cover_hits.exists(name) ? model.cover_hits[name] : 0;
endfunction

function automatic void op_cover(ref string names[$], input int op);
  /*verilator no_inline_task*/
  for (int scope = 0; scope < 3; scope++) begin
    for (int mtype = 0; mtype < ((op == OP_FENCE) ? 1 : 3); mtype++) begin
      names.push_back($sformatf("op%0d.scope%0d.mtype%0d", op, scope, mtype));
    end
  end
  for (int sem = 0; sem < 4; sem++) names.push_back($sformatf("op%0d.sem%0d", op, sem));
endfunction

function automatic void list_cover(ref string names[$], input string more[$]);
  foreach (more[i]) names.push_back(more[i]);
endfunction

function automatic string_queue_t raw_cover();
  /*verilator no_inline_task*/
  string names[$];
  op_cover(names, OP_LOAD);
  op_cover(names, OP_STORE);
  op_cover(names, OP_FENCE);
  list_cover(names, '{
             "rule.own_store",
             "rule.cluster_store",
             "rule.own_read",
             "rule.message_passing",
             "rule.acquire",
             "rule.system_acquire",
             "rule.memory_read",
             "rule.back_end_read",
             "rule.uncached_upper"
             });
  return names;
endfunction

function automatic string_queue_t litmus_cover();
  /*verilator no_inline_task*/
  string names[$];
  list_cover(names, '{
             "rule.message_passing",
             "rule.acquire",
             "rule.system_acquire",
             "rule.memory_read",
             "rule.atomic_newest",
             "rule.atomic_chain"
             });
  return names;
endfunction

function automatic string_queue_t atomic_cover();
  /*verilator no_inline_task*/
  string names[$];
  op_cover(names, OP_ATOMIC);
  for (int op = 0; op < 16; op++) begin
    names.push_back($sformatf("amo%0d.size0", op));
    names.push_back($sformatf("amo%0d.size1", op));
  end
  list_cover(names, '{
             "rule.own_atomic",
             "rule.memory_read",
             "rule.atomic_newest",
             "rule.atomic_chain",
             "error.expected",
             "error.required"
             });
  return names;
endfunction

// Every bin must be hit, or the run did not do what it claims
function automatic void report_cover(string_queue_t names);
  /*verilator no_inline_task*/
  int missed;
  missed = 0;
  foreach (names[i]) begin
    $display("COVER %-24s %0d", names[i], cover_count(names[i]));
    if (cover_count(names[i]) == 0) missed++;
  end
  if (missed != 0) $fatal(1, "%0d cover points missed", missed);
endfunction
