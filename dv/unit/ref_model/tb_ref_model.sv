// =============================================================================
// tb_ref_model.sv
// Scripted histories against the reference model
// =============================================================================

module tb_ref_model;

  import thb_ref_pkg::*;

  // ===========================================================================
  // Addresses of the histories
  // ===========================================================================

  localparam addr_t X = 40'h00_0001_0000;
  localparam addr_t Y = 40'h00_0002_0100;
  localparam addr_t F = 40'h00_0003_0240;
  localparam addr_t U = 40'h00_0004_0300;
  localparam addr_t Z = 40'h00_0005_0000;

  typedef struct {
    int          op;
    int          size;
    logic [63:0] old;
    logic [63:0] operand;
    logic [63:0] cmp;
    logic [63:0] result;
  } opcode_row_t;

  thb_ref_model m;

  string        scenario;
  int           expect_uid   [$];
  bit           expect_ok    [$];
  string        expect_name  [$];
  int           cases_passed;
  int           cases_failed;

  // ===========================================================================
  // History helpers
  // ===========================================================================

  function automatic chunk_t word_at(addr_t addr, logic [63:0] value, int bytes);
    chunk_t data;
    data = '0;
    for (int i = 0; i < bytes; i++) data[8*(int'(addr[5:0])+i)+:8] = value[8*i+:8];
    return data;
  endfunction

  function automatic mask_t mask_at(addr_t addr, int bytes);
    mask_t mask;
    mask = '0;
    for (int i = 0; i < bytes; i++) mask[int'(addr[5:0])+i] = 1'b1;
    return mask;
  endfunction

  function automatic void start(string name);
    scenario = name;
    m.reset(0);
    expect_uid.delete();
    expect_ok.delete();
    expect_name.delete();
    m.touch_chunk(X, '0);
    m.touch_chunk(Y, '0);
    m.touch_chunk(F, '0);
    m.touch_chunk(U, '0);
    for (int c = 0; c < 4; c++) m.touch_chunk(Z + addr_t'(64 * c), '0);
  endfunction

  function automatic int store(int cluster, int wave, addr_t addr, logic [31:0] value, int sem,
                               int scope, int mtype, longint t);
    int uid;
    uid = m.new_uid();
    m.core_accept(uid, cluster, OP_STORE, scope, sem, mtype, wave, (addr >> 6) << 6, mask_at(addr, 4
                  ), word_at(addr, value, 4), 0, 0, 0, t);
    return uid;
  endfunction

  function automatic int load(int cluster, int wave, addr_t addr, int sem, int scope, int mtype,
                              longint t);
    int uid;
    uid = m.new_uid();
    m.core_accept(uid, cluster, OP_LOAD, scope, sem, mtype, wave, (addr >> 6) << 6, '1, '0, 0, 0, 0,
                  t);
    return uid;
  endfunction

  function automatic int fence(int cluster, int wave, int sem, int scope, longint t);
    int uid;
    uid = m.new_uid();
    m.core_accept(uid, cluster, OP_FENCE, scope, sem, MTYPE_AGENT, wave, '0, '0, '0, 0, 0, 0, t);
    return uid;
  endfunction

  function automatic int atomic(int cluster, int wave, addr_t addr, int op, int size,
                                logic [63:0] operand, logic [63:0] cmp, int sem, int scope,
                                int mtype, longint t);
    int uid;
    uid = m.new_uid();
    m.core_accept(uid, cluster, OP_ATOMIC, scope, sem, mtype, wave, addr, '0, word_at(
                  addr, operand, size ? 8 : 4), op, size, cmp, t);
    return uid;
  endfunction

  function automatic void answer(int uid, logic [63:0] value, addr_t addr, int bytes, longint t);
    m.core_response(uid, 1'b0, (bytes == 0) ? '0 : word_at(addr, value, bytes), t);
  endfunction

  function automatic void answer_error(int uid, longint t);
    m.core_response(uid, 1'b1, '0, t);
  endfunction

  function automatic void expect_result(int uid, bit ok, string name);
    expect_uid.push_back(uid);
    expect_ok.push_back(ok);
    expect_name.push_back(name);
  endfunction

  function automatic void finish();
    m.drain();
    foreach (expect_uid[i]) begin
      bit accepted;
      if (!m.verdict.exists(expect_uid[i])) begin
        $display("FAIL %s / %s: never checked", scenario, expect_name[i]);
        cases_failed++;
        continue;
      end
      accepted = (m.verdict[expect_uid[i]] == 0);
      if (accepted == expect_ok[i]) begin
        cases_passed++;
      end else begin
        cases_failed++;
        $display("FAIL %s / %s: model %s, expected %s", scenario, expect_name[i],
                 accepted ? "accepted" : "rejected", expect_ok[i] ? "accept" : "reject");
        if (!accepted) $display("  %s", m.last_case);
      end
    end
  endfunction

  // ===========================================================================
  // Histories
  // ===========================================================================

  // Load outcome against a fresh history each time
  task automatic history_initial();
    int l;
    start("initial value");
    l = load(1, 0, X, 0, SCOPE_AGENT, MTYPE_AGENT, 10);
    answer(l, 0, X, 4, 20);
    expect_result(l, 1, "untouched byte reads memory");
    l = load(1, 1, Y, 0, SCOPE_AGENT, MTYPE_AGENT, 10);
    answer(l, 32'h55, Y, 4, 20);
    expect_result(l, 0, "value never written");
    finish();
  endtask

  task automatic history_own_and_cluster_store(bit returns_new, bit same_wave);
    int s;
    int l;
    start($sformatf("own and cluster store, new %0d, same wave %0d", returns_new, same_wave));
    s = store(0, 3, X, 32'h11, 0, SCOPE_WG, MTYPE_AGENT, 10);
    l = load(0, same_wave ? 3 : 9, X, 0, SCOPE_WG, MTYPE_AGENT, 20);
    answer(l, returns_new ? 32'h11 : 0, X, 4, 30);
    expect_result(l, returns_new, "store before load of the cluster");
    finish();
  endtask

  task automatic history_other_cluster();
    int s;
    int l;
    start("other cluster without synchronization");
    s = store(0, 0, X, 32'h21, 0, SCOPE_WG, MTYPE_AGENT, 10);
    l = load(1, 0, X, 0, SCOPE_AGENT, MTYPE_AGENT, 20);
    answer(l, 0, X, 4, 30);
    expect_result(l, 1, "old value");
    l = load(1, 1, X, 0, SCOPE_AGENT, MTYPE_AGENT, 20);
    answer(l, 32'h21, X, 4, 30);
    expect_result(l, 1, "new value");
    l = load(1, 2, X, 0, SCOPE_AGENT, MTYPE_AGENT, 20);
    s = store(0, 0, X, 32'h22, 0, SCOPE_WG, MTYPE_AGENT, 40);
    answer(l, 32'h22, X, 4, 35);
    expect_result(l, 0, "value of a store accepted after the response");
    finish();
  endtask

  task automatic history_own_read();
    int s;
    int l;
    start("own read");
    s = store(0, 0, X, 32'h31, 0, SCOPE_WG, MTYPE_AGENT, 10);
    l = load(1, 0, X, 0, SCOPE_AGENT, MTYPE_AGENT, 20);
    answer(l, 32'h31, X, 4, 30);
    expect_result(l, 1, "first read sees the store");
    l = load(1, 0, X, 0, SCOPE_AGENT, MTYPE_AGENT, 40);
    answer(l, 0, X, 4, 50);
    expect_result(l, 0, "second read goes back");
    l = load(1, 1, X, 0, SCOPE_AGENT, MTYPE_AGENT, 40);
    answer(l, 0, X, 4, 50);
    expect_result(l, 1, "another wavefront may read the old value");
    finish();
  endtask

  // Data, then a store-release of the flag; the reader acquires in between
  task automatic history_message_passing(int acquire_scope, longint reader, bit flag_new,
                                         bit data_new, bit expect_ok);
    int s;
    int r;
    int l;
    int a;
    start($sformatf(
          "message passing, acquire scope %0d, reader at %0d, flag %0d, data %0d",
          acquire_scope,
          reader,
          flag_new,
          data_new
          ));
    s = store(0, 0, X, 32'h77, 0, SCOPE_WG, MTYPE_AGENT, 100);
    r = store(0, 0, F, 32'h1, 2, SCOPE_AGENT, MTYPE_AGENT, 110);
    answer(r, 0, F, 0, 130);
    l = load(1, 0, F, 0, SCOPE_AGENT, MTYPE_AGENT, reader);
    answer(l, flag_new ? 32'h1 : 0, F, 4, reader + 5);
    a = fence(1, 0, 1, acquire_scope, reader + 6);
    answer(a, 0, F, 0, reader + 10);
    l = load(1, 0, X, 0, SCOPE_AGENT, MTYPE_AGENT, reader + 11);
    answer(l, data_new ? 32'h77 : 0, X, 4, reader + 15);
    expect_result(l, expect_ok, "data load after the acquire");
    finish();
  endtask

  // Release fence, then a plain flag store; reader uses a load-acquire
  task automatic history_fence_then_flag(bit data_new, bit expect_ok);
    int s;
    int r;
    int l;
    start($sformatf("release fence then plain flag, data %0d", data_new));
    s = store(2, 5, X, 32'h44, 0, SCOPE_WG, MTYPE_SYSTEM, 100);
    r = fence(2, 5, 2, SCOPE_SYSTEM, 105);
    answer(r, 0, X, 0, 140);
    s = store(2, 5, F, 32'h9, 0, SCOPE_WG, MTYPE_SYSTEM, 150);
    l = load(6, 2, F, 1, SCOPE_AGENT, MTYPE_SYSTEM, 200);
    answer(l, 32'h9, F, 4, 220);
    l = load(6, 2, X, 0, SCOPE_AGENT, MTYPE_SYSTEM, 230);
    answer(l, data_new ? 32'h44 : 0, X, 4, 240);
    expect_result(l, expect_ok, "data load after the load-acquire");
    finish();
  endtask

  // An atomic before the store-release must be seen with the flag
  task automatic history_release_atomic(bit data_new, bit expect_ok);
    int at;
    int r;
    int l;
    start($sformatf("release waits for an atomic, data %0d", data_new));
    at = atomic(0, 0, X, AMO_SWAP, 0, 32'h1, 0, 0, SCOPE_AGENT, MTYPE_AGENT, 100);
    r  = store(0, 0, F, 32'h1, 2, SCOPE_AGENT, MTYPE_AGENT, 101);
    answer(at, 0, X, 4, 300);
    answer(r, 0, F, 0, 310);
    l = load(1, 0, F, 1, SCOPE_AGENT, MTYPE_AGENT, 320);
    answer(l, 32'h1, F, 4, 330);
    l = load(1, 0, X, 0, SCOPE_AGENT, MTYPE_AGENT, 340);
    answer(l, data_new ? 32'h1 : 0, X, 4, 350);
    expect_result(l, expect_ok, "atomic's value after the flag");
    expect_result(at, 1, "swap returns the old value");
    finish();
  endtask

  // Release by another wavefront drains the whole cluster
  task automatic history_release_other_wave(bit data_new, bit expect_ok);
    int s;
    int r;
    int l;
    int a;
    start($sformatf("release sends other wavefronts' stores, data %0d", data_new));
    s = store(0, 0, X, 32'h5, 0, SCOPE_WG, MTYPE_AGENT, 10);
    r = fence(0, 0, 2, SCOPE_WG, 11);
    answer(r, 0, X, 0, 12);
    a = fence(0, 1, 1, SCOPE_WG, 20);
    answer(a, 0, X, 0, 21);
    r = store(0, 1, F, 32'h1, 2, SCOPE_AGENT, MTYPE_AGENT, 22);
    answer(r, 0, F, 0, 60);
    l = load(1, 0, F, 0, SCOPE_AGENT, MTYPE_AGENT, 70);
    answer(l, 32'h1, F, 4, 80);
    a = fence(1, 0, 1, SCOPE_AGENT, 81);
    answer(a, 0, F, 0, 90);
    l = load(1, 0, X, 0, SCOPE_AGENT, MTYPE_AGENT, 91);
    answer(l, data_new ? 32'h5 : 0, X, 4, 100);
    expect_result(l, expect_ok, "other wavefront's store");
    finish();
  endtask

  // Counter of three adds; the last reply is the one under test
  task automatic history_counter(logic [31:0] last_old, bit expect_ok, logic [7:0] memory,
                                 bit memory_ok);
    int a0;
    int a1;
    int a2;
    start($sformatf("atomic counter, last old %0d, memory %0d", last_old, memory));
    a0 = atomic(0, 0, Y, AMO_ADD, 0, 1, 0, 0, SCOPE_AGENT, MTYPE_AGENT, 10);
    a1 = atomic(1, 0, Y, AMO_ADD, 0, 1, 0, 0, SCOPE_AGENT, MTYPE_AGENT, 11);
    a2 = atomic(2, 0, Y, AMO_ADD, 0, 1, 0, 0, SCOPE_WG, MTYPE_AGENT, 12);
    answer(a1, 0, Y, 4, 40);
    answer(a0, 1, Y, 4, 42);
    answer(a2, last_old, Y, 4, 45);
    expect_result(a1, 1, "first add");
    expect_result(a0, 1, "second add");
    expect_result(a2, expect_ok, "third add");
    finish();
    begin
      bit ok;
      ok = m.final_check(Y, memory);
      if (ok == memory_ok) cases_passed++;
      else begin
        cases_failed++;
        $display("FAIL %s / final memory %0d: model %0d", scenario, memory, ok);
      end
    end
  endtask

  // An atomic that responds late may still be the value a load returned
  task automatic history_late_atomic();
    int at;
    int l;
    start("load returns an atomic's value before the atomic responds");
    at = atomic(0, 0, Y, AMO_ADD, 1, 64'h1_0000_0001, 0, 0, SCOPE_AGENT, MTYPE_AGENT, 10);
    l  = load(3, 0, Y, 0, SCOPE_AGENT, MTYPE_AGENT, 12);
    answer(l, 64'h1_0000_0001, Y, 8, 50);
    answer(at, 0, Y, 8, 100);
    expect_result(l, 1, "load of the atomic's result");
    expect_result(at, 1, "64-bit add");
    finish();
  endtask

  task automatic history_store_then_atomic(logic [31:0] old, bit expect_ok);
    int s;
    int at;
    start($sformatf("store then atomic of one wavefront, old %0d", old));
    s  = store(4, 7, Y, 32'h10, 0, SCOPE_WG, MTYPE_AGENT, 10);
    at = atomic(4, 7, Y, AMO_ADD, 0, 1, 0, 0, SCOPE_AGENT, MTYPE_AGENT, 11);
    answer(at, old, Y, 4, 30);
    expect_result(at, expect_ok, "atomic reads the store");
    finish();
  endtask

  task automatic history_uncached(bit returns_store, bit expect_ok);
    int l;
    int s;
    start($sformatf("uncached load then store, returns store %0d", returns_store));
    l = load(0, 0, U, 0, SCOPE_AGENT, MTYPE_UNCACHED, 10);
    s = store(0, 0, U, 32'h66, 0, SCOPE_WG, MTYPE_UNCACHED, 11);
    answer(l, returns_store ? 32'h66 : 0, U, 4, 50);
    expect_result(l, expect_ok, "uncached load");
    finish();
  endtask

  // Host writes X then F in memory; cluster 1 reads F at system scope
  task automatic history_host(int acquire_scope, bit flag_new, bit data_new, bit flag_ok,
                              bit data_ok);
    int l;
    int a;
    start($sformatf(
          "host message passing, acquire scope %0d, flag %0d, data %0d",
          acquire_scope,
          flag_new,
          data_new
          ));
    l = load(0, 0, X, 0, SCOPE_AGENT, MTYPE_SYSTEM, 5);
    answer(l, 0, X, 4, 8);
    m.host_write(X, 8'h1, 100);
    m.host_write(F, 8'h1, 101);
    l = load(1, 0, F, 0, SCOPE_SYSTEM, MTYPE_SYSTEM, 110);
    answer(l, flag_new ? 1 : 0, F, 4, 200);
    expect_result(l, flag_ok, "system-scope flag load");
    a = fence(1, 0, 1, acquire_scope, 210);
    answer(a, 0, F, 0, 260);
    l = load(1, 0, X, 0, SCOPE_AGENT, MTYPE_SYSTEM, 270);
    answer(l, data_new ? 1 : 0, X, 4, 280);
    expect_result(l, data_ok, "agent-scope data load");
    finish();
  endtask

  task automatic history_errors();
    int at;
    int l;
    start("error responses");
    at = atomic(0, 0, Y, 11, 0, 1, 0, 0, SCOPE_AGENT, MTYPE_AGENT, 10);
    answer_error(at, 20);
    expect_result(at, 1, "reserved opcode with error");
    at = atomic(0, 1, Y, 15, 1, 1, 0, 0, SCOPE_AGENT, MTYPE_AGENT, 10);
    answer(at, 0, Y, 8, 20);
    expect_result(at, 0, "reserved opcode without error");
    l = load(0, 2, Y, 0, SCOPE_AGENT, MTYPE_AGENT, 30);
    answer(l, 0, Y, 4, 40);
    expect_result(l, 1, "reserved opcode changed nothing");
    l = load(0, 3, X, 0, SCOPE_AGENT, MTYPE_AGENT, 30);
    answer_error(l, 40);
    expect_result(l, 0, "error on a plain load");
    m.set_surface(2, 32'h13, Z, 1, 1);
    l = load(0, 4, Z, 0, SCOPE_AGENT, MTYPE_UNCACHED, 50);
    answer_error(l, 60);
    expect_result(l, 1, "uncached load of a managed block");
    l = load(0, 5, Z + 64, 0, SCOPE_AGENT, MTYPE_SYSTEM, 50);
    answer(l, 0, Z, 4, 60);
    expect_result(l, 0, "system-coherent load of a managed block without error");
    l = load(0, 6, Z + 128, 0, SCOPE_AGENT, MTYPE_AGENT, 50);
    answer(l, 0, Z, 4, 60);
    expect_result(l, 1, "agent-coherent load of a managed block");
    finish();
  endtask

  task automatic history_back_end(longint read_at, bit data_new, bit expect_ok);
    int w;
    int r;
    block_t data;
    block_mask_t strb;
    start($sformatf("back-end write then read at %0d, new %0d", read_at, data_new));
    data = '0;
    strb = '0;
    for (int i = 0; i < 256; i++) begin
      data[8*i+:8] = 8'(i + 1);
      strb[i] = 1'b1;
    end
    w = m.new_uid();
    m.zb_accept(w, 3, 1'b1, 3, Z, data, strb, 10);
    r = m.new_uid();
    m.zb_accept(r, 3, 1'b0, 2, Z + 128, '0, '0, read_at);
    m.zb_response(w, 1'b0, '0, 20);
    m.zb_response(r, 1'b0, data_new ? data : '0, read_at + 30);
    expect_result(r, expect_ok, "line read");
    finish();
  endtask

  // Two stores of one cluster settle the final value, two clusters do not
  task automatic history_final();
    int s;
    int r;
    start("final memory image");
    s = store(0, 0, X, 32'h1, 0, SCOPE_WG, MTYPE_AGENT, 10);
    s = store(0, 1, X, 32'h2, 0, SCOPE_WG, MTYPE_AGENT, 11);
    s = store(5, 0, Y, 32'h3, 0, SCOPE_WG, MTYPE_AGENT, 10);
    s = store(6, 0, Y, 32'h4, 0, SCOPE_WG, MTYPE_AGENT, 11);
    r = fence(5, 0, 2, SCOPE_SYSTEM, 20);
    answer(r, 0, X, 0, 30);
    s = store(6, 0, F, 32'h5, 0, SCOPE_WG, MTYPE_AGENT, 10);
    r = fence(6, 0, 2, SCOPE_AGENT, 20);
    answer(r, 0, X, 0, 30);
    s = store(7, 0, F, 32'h6, 0, SCOPE_WG, MTYPE_AGENT, 40);
    finish();
    final_case(X, 8'h2, 1, "later store of one cluster");
    final_case(X, 8'h1, 0, "earlier store of one cluster");
    final_case(Y, 8'h3, 1, "racing store, first cluster");
    final_case(Y, 8'h4, 1, "racing store, second cluster");
    final_case(F, 8'h5, 0, "store acknowledged before a later store was accepted");
    final_case(F, 8'h6, 1, "store after an acknowledged one");
    final_case(F + 1, 8'h0, 1, "untouched byte of a written word");
  endtask

  function automatic void final_case(addr_t addr, logic [7:0] value, bit ok, string name);
    bit result;
    result = m.final_check(addr, value);
    if (result == ok) cases_passed++;
    else begin
      cases_failed++;
      $display("FAIL %s / %s: model %0d", scenario, name, result);
    end
  endfunction

  // Opcodes at both sizes against hand-computed results
  task automatic opcode_table();
    opcode_row_t rows[$];
    rows = '{
        '{AMO_ADD, 0, 64'hFFFF_FFFF, 64'h2, 0, 64'h1},
        '{AMO_ADD, 1, 64'hFFFF_FFFF, 64'h2, 0, 64'h1_0000_0001},
        '{AMO_AND, 0, 64'hF0F0_1234, 64'h0FF0_FFFF, 0, 64'h00F0_1234},
        '{AMO_OR, 1, 64'h8000_0000_0000_0000, 64'h1, 0, 64'h8000_0000_0000_0001},
        '{AMO_XOR, 0, 64'hAAAA_AAAA, 64'hFFFF_0000, 0, 64'h5555_AAAA},
        '{AMO_SMIN, 0, 64'h0000_0005, 64'hFFFF_FFFE, 0, 64'hFFFF_FFFE},
        '{AMO_SMIN, 1, 64'h0000_0000_FFFF_FFFE, 64'h5, 0, 64'h5},
        '{AMO_SMAX, 0, 64'h8000_0000, 64'h7FFF_FFFF, 0, 64'h7FFF_FFFF},
        '{AMO_SMAX, 1, 64'hFFFF_FFFF_FFFF_FFFF, 64'h0, 0, 64'h0},
        '{AMO_UMIN, 0, 64'h0000_0005, 64'hFFFF_FFFE, 0, 64'h5},
        '{AMO_UMIN, 1, 64'hFFFF_FFFF_0000_0000, 64'h1_0000_0000, 0, 64'h1_0000_0000},
        '{AMO_UMAX, 0, 64'h8000_0000, 64'h7FFF_FFFF, 0, 64'h8000_0000},
        '{AMO_UMAX, 1, 64'h1, 64'hFFFF_FFFF_FFFF_FFFF, 0, 64'hFFFF_FFFF_FFFF_FFFF},
        '{AMO_SWAP, 0, 64'h1234_5678, 64'hDEAD_BEEF, 0, 64'hDEAD_BEEF},
        '{AMO_CAS, 0, 64'h7, 64'h9, 64'h7, 64'h9},
        '{AMO_CAS, 0, 64'h7, 64'h9, 64'h8, 64'h7},
        '{AMO_CAS, 1, 64'h1_0000_0007, 64'h9, 64'h7, 64'h1_0000_0007},
        '{AMO_CAS, 1, 64'h1_0000_0007, 64'h9, 64'h1_0000_0007, 64'h9}
    };
    scenario = "atomic opcodes";
    foreach (rows[i]) begin
      logic [63:0] got;
      got = amo_apply(rows[i].op, rows[i].size, rows[i].old, rows[i].operand, rows[i].cmp);
      if (got == rows[i].result) cases_passed++;
      else begin
        cases_failed++;
        $display("FAIL opcode %0d size %0d: %h, expected %h", rows[i].op, rows[i].size, got,
                 rows[i].result);
      end
    end
  endtask

  task automatic litmus_table();
    scenario = "store buffering";
    check_bit(sb_allowed(SCOPE_AGENT, 3, SCOPE_AGENT, 3, 1, 1), 0, "agent fences, both old");
    check_bit(sb_allowed(SCOPE_SYSTEM, 0, SCOPE_AGENT, 3, 1, 1), 0, "mixed fences, both old");
    check_bit(sb_allowed(SCOPE_AGENT, 3, SCOPE_AGENT, 3, 1, 0), 1, "agent fences, one new");
    check_bit(sb_allowed(SCOPE_WG, 3, SCOPE_AGENT, 3, 1, 1), 1, "workgroup fence, both old");
    check_bit(sb_allowed(SCOPE_AGENT, 2, SCOPE_AGENT, 3, 1, 1), 1, "release only, both old");
  endtask

  function automatic void check_bit(bit got, bit want, string name);
    if (got == want) cases_passed++;
    else begin
      cases_failed++;
      $display("FAIL %s / %s: %0d, expected %0d", scenario, name, got, want);
    end
  endfunction

  function automatic void slice_table();
    scenario = "slice hash";
    check_bit(slice_of(40'h0000_0000_00) == 2'd0, 1, "zero");
    check_bit(slice_of(40'h0000_0001_00) == 2'd1, 1, "A[8]");
    check_bit(slice_of(40'h0000_0000_80) == 2'd0, 1, "second line of a block");
    check_bit(slice_of(40'h0000_0004_00) == 2'd1, 1, "A[10] folds in");
    check_bit(slice_of(40'hC0_0000_0000) == 2'd3, 1, "A[39:38]");
    check_bit(slice_of(40'hC0_0000_0300) == 2'd0, 1, "A[39:38] cancels A[9:8]");
  endfunction

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    m = new();

    history_initial();
    history_own_and_cluster_store(1, 1);
    history_own_and_cluster_store(0, 1);
    history_own_and_cluster_store(1, 0);
    history_own_and_cluster_store(0, 0);
    history_other_cluster();
    history_own_read();
    history_message_passing(SCOPE_AGENT, 140, 1, 1, 1);
    history_message_passing(SCOPE_AGENT, 140, 1, 0, 0);
    history_message_passing(SCOPE_SYSTEM, 140, 1, 0, 0);
    history_message_passing(SCOPE_WG, 140, 1, 0, 1);
    history_message_passing(SCOPE_AGENT, 140, 0, 0, 0);
    history_message_passing(SCOPE_AGENT, 112, 0, 0, 1);
    history_message_passing(SCOPE_AGENT, 112, 1, 0, 0);
    history_message_passing(SCOPE_WG, 112, 1, 0, 1);
    history_fence_then_flag(1, 1);
    history_fence_then_flag(0, 0);
    history_release_atomic(1, 1);
    history_release_atomic(0, 0);
    history_release_other_wave(1, 1);
    history_release_other_wave(0, 0);
    history_counter(2, 1, 8'h3, 1);
    history_counter(1, 0, 8'h3, 0);
    history_counter(0, 0, 8'h3, 0);
    history_late_atomic();
    history_store_then_atomic(32'h10, 1);
    history_store_then_atomic(32'h0, 0);
    history_uncached(0, 1);
    history_uncached(1, 0);
    history_host(SCOPE_SYSTEM, 1, 1, 1, 1);
    history_host(SCOPE_SYSTEM, 1, 0, 1, 0);
    history_host(SCOPE_AGENT, 1, 0, 1, 1);
    history_host(SCOPE_SYSTEM, 0, 0, 0, 0);
    history_errors();
    history_back_end(5, 0, 1);
    history_back_end(5, 1, 1);
    history_back_end(30, 0, 0);
    history_back_end(30, 1, 1);
    history_final();
    opcode_table();
    litmus_table();
    slice_table();

    $display("ref_model: %0d cases passed, %0d failed", cases_passed, cases_failed);
    if (cases_failed != 0) $fatal(1, "reference model self-check failed");
    $display("TEST PASSED");
    $finish;
  end

endmodule
