// =============================================================================
// tb_l2_slice_reach.svh
// Slice cases for served joins and fills without room
// =============================================================================

`include "l2/thb_l2_fields.vh"

// ===========================================================================
// Watched tracker
// ===========================================================================

// The tracker allocated next for a block is watched: its fill grant, its
// LINE grants, the joins to its wait list and the wait entries that took
// its forwarded beats. Signals are read at the tracker unit's ports.
logic   [31:0] reach_block = '1;
bit            reach_armed = 1'b0;
int            reach_trk = -1;
int            reach_alloc_entry = -1;
longint        reach_fill_cycle = 0;
int            reach_fill_grants = 0;
int            reach_join_entry       [            $];
int            reach_join_cluster     [            $];
longint        reach_join_cycle       [            $];
int            reach_join_served      [            $];
int            reach_line_entry       [            $];
longint        reach_line_cycle       [            $];
int            reach_served           [`THB_L2_WAITS];
int            reach_fwd_beats = 0;

always @(posedge clk) begin
  if (rst_n && u_dut.u_trk.cmd_alloc && reach_armed &&
      (u_dut.u_trk.cmd_alloc_info[`THB_TA_LINE_MSB:`THB_TA_LINE_LSB+1] == reach_block)) begin
    reach_armed = 1'b0;
    reach_trk = int'(u_dut.u_trk.free_trk);
    reach_alloc_entry = int'(u_dut.u_trk.cmd_alloc_info[`THB_TA_ENTRY_MSB:`THB_TA_ENTRY_LSB]);
  end
  if (rst_n && (reach_trk >= 0)) begin
    if (u_dut.u_trk.fwd_taken && (int'(u_dut.u_trk.s_dec_trk) == reach_trk)) begin
      reach_served[u_dut.u_trk.m_fwd_entry] = u_dut.u_trk.m_fwd_second ? 2 : 1;
      reach_fwd_beats++;
    end
    if (u_dut.u_trk.cmd_join && (int'(u_dut.u_trk.cmd_trk2) == reach_trk)) begin
      reach_join_entry.push_back(int'(u_dut.u_trk.cmd_entry));
      reach_join_cluster.push_back(
          int'(u_dut.u_trk.u_pool.desc_reg[u_dut.u_trk.cmd_entry][`THB_WD_CLUSTER_MSB:`THB_WD_CLUSTER_LSB]));
      reach_join_cycle.push_back(cycle);
      reach_join_served.push_back(reach_served[u_dut.u_trk.cmd_entry]);
    end
    if (u_dut.u_trk.grant_fill && (int'(u_dut.u_trk.grant_trk) == reach_trk)) begin
      if (reach_fill_grants == 0) reach_fill_cycle = cycle;
      reach_fill_grants++;
    end
    if (u_dut.u_trk.grant_line && (int'(u_dut.u_trk.grant_trk) == reach_trk)) begin
      reach_line_entry.push_back(int'(u_dut.u_trk.line_cand_entry));
      reach_line_cycle.push_back(cycle);
    end
  end
end

// Watch the tracker that the next allocation for the block takes
task automatic reach_watch(logic [39:0] a);
  reach_block = a[39:8];
  reach_trk = -1;
  reach_alloc_entry = -1;
  reach_fill_cycle = 0;
  reach_fill_grants = 0;
  reach_join_entry.delete();
  reach_join_cluster.delete();
  reach_join_cycle.delete();
  reach_join_served.delete();
  reach_line_entry.delete();
  reach_line_cycle.delete();
  for (int e = 0; e < `THB_L2_WAITS; e++) reach_served[e] = 0;
  reach_fwd_beats = 0;
  reach_armed = 1'b1;
endtask

task automatic reach_wait_alloc(string what);
  for (int n = 0; n < 2000 && reach_trk < 0; n++) @(posedge clk);
  if (reach_trk < 0) $fatal(1, "MISMATCH no tracker allocated for %s", what);
endtask

task automatic reach_wait_joins(int count, string what);
  for (int n = 0; n < 2000 && reach_join_entry.size() < count; n++) @(posedge clk);
  if (reach_join_entry.size() < count) begin
    $fatal(1, "MISMATCH %0d of %0d requests joined the list of %s", reach_join_entry.size(), count,
           what);
  end
endtask

task automatic reach_wait_room_used(int c);
  for (int n = 0; n < 2000 && rsp_held[c] < RSP_DEPTH; n++) @(posedge clk);
  if (rsp_held[c] < RSP_DEPTH) begin
    $fatal(1, "MISMATCH cluster %0d holds %0d response beats, expected %0d", c, rsp_held[c],
           RSP_DEPTH);
  end
endtask

function automatic bit reach_same_order();
  if (reach_line_entry.size() != reach_join_entry.size()) return 1'b0;
  foreach (reach_line_entry[i]) if (reach_line_entry[i] != reach_join_entry[i]) return 1'b0;
  return 1'b1;
endfunction

// Rows of the set whose half holds the given 64 bytes, in the banks of that
// half
function automatic int reach_rows_holding(logic [39:0] a, logic [511:0] bytes);
  logic [71:0] stored;
  int          found;
  bit          same;
  found = 0;
  for (int row = int'(a[18:10]) * 8; row < int'(a[18:10]) * 8 + 8; row++) begin
    for (int bank = int'(a[6]); bank < 4; bank += 2) begin
      same = 1'b1;
      for (int w = 0; w < 8; w++) begin
        stored = peek(bank, w, row);
        if (stored[63:0] !== bytes[w*64+:64]) same = 1'b0;
      end
      if (same) found++;
    end
  end
  return found;
endfunction

function automatic logic [511:0] reach_image_chunk(logic [39:0] a);
  logic [511:0] bytes;
  for (int i = 0; i < 64; i++) bytes[i*8+:8] = image_read({a[39:6], 6'd0} + 40'(i));
  return bytes;
endfunction

function automatic bit reach_open(logic [39:0] a);
  foreach (expect_table[k]) if (expect_table[k].addr == a) return 1'b1;
  return 1'b0;
endfunction

// ===========================================================================
// Join on the wait entry of a served part
// ===========================================================================

// Hits of a resident line from cluster 7 until the next single-entry
// admission takes the given wait entry. The entry a request gets is not
// visible at the ports, so the pool's next free entry is read instead.
task automatic reach_steer(int entry, logic [39:0] filler);
  /*verilator no_inline_task*/
  int n;
  n = 0;
  while ((int'(u_dut.u_trk.wait_free0) != entry) && (n < 2 * `THB_L2_WAITS)) begin
    read(7, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, filler);
    wait_addr_done(filler, 2000);
    wait_cycles(2);
    n++;
  end
  $display("next free wait entry %0d after %0d filler reads, wanted %0d", u_dut.u_trk.wait_free0,
           n, entry);
endtask

// A 256-byte read of a missing block is answered from the decoded beats,
// and a read of cluster 2, which withholds its credits, keeps the pair
// tracker's list open behind it. Reads of the block that take the freed
// wait entries of the two parts then join that list. Each must be served
// from the array when its LINE operation comes.
task automatic case_reach_served_join();
  /*verilator no_inline_task*/
  logic [39:0] block;
  logic [39:0] hot;
  logic [39:0] filler;
  logic [39:0] held_read;
  logic [ 3:0] code;
  int          part_entry   [2];
  int          served_joins [2];
  int          joins_before;
  bit          granted;
  $display("case: reads joining a pair tracker on the wait entries of served parts");
  thb_zcodec_stim_pkg::cases.delete();
  thb_zcodec_stim_pkg::add_planes(`THB_ZFMT_D24);
  block = block_addr(2, 20, 9'd210);
  code  = store_encoded(block, thb_zcodec_stim_pkg::cases[0].block);
  if (code == `THB_ZCODE_RAW || code == `THB_ZCODE_CLEAR) begin
    $fatal(1, "MISMATCH served join block stored with code %0d", code);
  end

  // Resident lines for the credit hits and the filler reads
  hot = case_line(11, 9'd211);
  filler = case_line(12, 9'd212);
  read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, hot);
  read(7, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, filler);
  wait_idle();

  // Block read with its payload held, then cluster 2's read behind it
  reach_watch(block);
  u_mem.hold_read(block);
  u_mem.hold_read(block + 40'd128);
  read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, block);
  reach_wait_alloc("the block read");
  reach_wait_joins(1, "the block read");
  credit_hold[2] = 1'b1;
  held_read = block + 40'd192;
  read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, held_read);
  reach_wait_joins(2, "the held read");
  for (int i = 0; i < 2; i++) read(2, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, hot);
  reach_wait_room_used(2);
  part_entry[0] = reach_alloc_entry;
  part_entry[1] = reach_join_entry[0];
  $display("tracker %0d, first part entry %0d, second part entry %0d, held read entry %0d",
           reach_trk, part_entry[0], part_entry[1], reach_join_entry[1]);

  // Fill, forwarded beats and the block's answer
  u_mem.release_read(block);
  u_mem.release_read(block + 40'd128);
  wait_addr_done(block, 3000);
  wait_cycles(20);
  $display("forwarded beats %0d, parts served from them: first %0d, second %0d", reach_fwd_beats,
           reach_served[part_entry[0]] != 0, reach_served[part_entry[1]] != 0);
  if (!reach_open(held_read)) begin
    check_failed("reach.list_held", "the read of cluster 2 was answered while it had no room");
  end

  // Reads that take the freed entries join behind the held read, with a
  // write and a block read after them
  joins_before = reach_join_entry.size();
  for (int p = 0; p < 2; p++) begin
    reach_steer(part_entry[p], filler);
    read(3 + p, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, block + 40'(128 * p + 64));
    reach_wait_joins(joins_before + p + 1, "a read on a freed entry");
  end
  write_partial(5, `THB_MTYPE_AGENT, `THB_SIZE_64, block + 40'd128);
  read(6, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, block);
  reach_wait_joins(joins_before + 4, "the write and the block read");
  wait_cycles(300);
  if (!reach_open(held_read) || (u_dut.u_trk.state_reg[reach_trk] == 0)) begin
    check_failed("reach.list_held", "the pair tracker's list closed while cluster 2 had no room");
  end

  // Credits back; everything is answered from the model
  credit_hold[2] = 1'b0;
  wait_answered(5000, "the served join case");
  wait_idle();

  // Reach: joins whose entry had taken forwarded beats of the same tracker,
  // each followed by a LINE grant of that entry
  served_joins = '{0, 0};
  for (int j = joins_before; j < reach_join_entry.size(); j++) begin
    if (reach_join_served[j] == 0) continue;
    served_joins[reach_join_served[j]-1]++;
    granted = 1'b0;
    foreach (reach_line_entry[g]) begin
      if ((reach_line_entry[g] == reach_join_entry[j]) &&
          (reach_line_cycle[g] > reach_join_cycle[j])) begin
        granted = 1'b1;
      end
    end
    if (!granted) begin
      check_failed("reach.served_join_line", $sformatf(
                   "entry %0d joined after it was served and had no LINE grant", reach_join_entry[j]
                   ));
    end
  end
  $display("joins on a served entry: %0d of the first part, %0d of the second part",
           served_joins[0], served_joins[1]);
  if (served_joins[0] == 0 || served_joins[1] == 0) begin
    check_failed("reach.served_join", $sformatf(
                 "joins on served entries of the first and second part: %0d and %0d",
                 served_joins[0],
                 served_joins[1]
                 ));
  end
endtask

// ===========================================================================
// Fill without room for a waiting read
// ===========================================================================

// Cluster 1's read allocates the line, cluster 0's read joins and gives its
// room back, then a write and a read of other clusters join behind it.
// Cluster 0 uses up its room with two block hits and keeps its credits, so
// the fill finds no room for its read. The list must stop at that read with
// the write not merged, then replay in arrival order once room returns.
task automatic reach_fill_room(bit managed, logic [8:0] set);
  /*verilator no_inline_task*/
  logic   [ 39:0] line;
  logic   [ 39:0] hot;
  logic   [ 39:0] held_read;
  longint         released;
  int             lines_before_release;
  logic   [511:0] old_bytes;
  logic   [511:0] new_bytes;
  int             filled_rows;
  int             written_rows;
  if (managed) $display("case: fill without room for a waiting read, managed block");
  else $display("case: fill without room for a waiting read, plain line");
  hot = case_line(13, set);
  read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, hot);
  wait_idle();
  if (managed) begin
    line = block_addr(2, 21, set);
    void'(store_encoded(line, random_data()));
  end else begin
    line = case_line(14, set);
  end

  reach_watch(line);
  u_mem.hold_read(line);
  u_mem.hold_read(line + 40'd128);
  read(1, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, line);
  reach_wait_alloc("the first read");
  credit_hold[0] = 1'b1;
  held_read = line + 40'd64;
  read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, held_read);
  reach_wait_joins(1, "the read without room");
  write_partial(3, `THB_MTYPE_AGENT, `THB_SIZE_64, line + 40'd64);
  reach_wait_joins(2, "the write");
  read(4, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_64, line + 40'd64);
  reach_wait_joins(3, "the last read");
  for (int i = 0; i < 2; i++) read(0, `THB_MTYPE_AGENT, 1'b0, `THB_SIZE_256, hot);
  reach_wait_room_used(0);
  $display("tracker %0d, entries: first read %0d, read without room %0d, write %0d, read %0d",
           reach_trk, reach_alloc_entry, reach_join_entry[0], reach_join_entry[1],
           reach_join_entry[2]);

  // The fill comes while cluster 0 has no room
  u_mem.release_read(line);
  u_mem.release_read(line + 40'd128);
  for (int n = 0; n < 3000 && reach_fill_grants == 0; n++) @(posedge clk);
  if (reach_fill_grants == 0) $fatal(1, "MISMATCH no FILL grant for %h", line);
  wait_addr_done(line, 3000);
  wait_cycles(600);
  lines_before_release = reach_line_entry.size();

  // The array holds the filled chunk, not the write, and cluster 0's held
  // read expects the filled bytes
  old_bytes = '0;
  foreach (expect_table[k]) begin
    if (expect_table[k].addr == held_read && (k / 256 == 0)) begin
      old_bytes = expect_table[k].data[1023:512];
    end
  end
  new_bytes = reach_image_chunk(held_read);
  filled_rows = reach_rows_holding(held_read, old_bytes);
  written_rows = reach_rows_holding(held_read, new_bytes);
  if (old_bytes == new_bytes) begin
    check_failed("reach.fill_room_merge", "the write changed no byte of the chunk");
  end else if (filled_rows != 1 || written_rows != 0) begin
    check_failed(
        "reach.fill_room_merge", $sformatf(
        "rows with the filled chunk %0d, with the written chunk %0d", filled_rows, written_rows));
  end
  if (lines_before_release != 0) begin
    check_failed("reach.fill_room_stop", $sformatf(
                 "%0d LINE grants while the waiting read had no room, first entry %0d",
                 lines_before_release,
                 reach_line_entry[0]
                 ));
  end
  if (!reach_open(held_read)) begin
    check_failed("reach.fill_room_stop", "the read without room was answered");
  end
  if (rsp_held[0] != RSP_DEPTH) begin
    check_failed("reach.fill_room_stop", $sformatf(
                 "cluster 0 held %0d beats at the fill, expected %0d", rsp_held[0], RSP_DEPTH));
  end

  // Room returns, and the list replays in arrival order
  released = cycle;
  credit_hold[0] = 1'b0;
  wait_answered(5000, "the fill room case");
  wait_idle();
  $display("FILL at cycle %0d, credits back at %0d, LINE grants at %0d %0d %0d", reach_fill_cycle,
           released, (reach_line_cycle.size() > 0) ? reach_line_cycle[0] : -1,
           (reach_line_cycle.size() > 1) ? reach_line_cycle[1] : -1,
           (reach_line_cycle.size() > 2) ? reach_line_cycle[2] : -1);
  if (!reach_same_order()) begin
    check_failed("reach.fill_room_order", $sformatf(
                 "LINE grants %p against joins %p", reach_line_entry, reach_join_entry));
  end else if (reach_line_cycle[0] < released) begin
    check_failed("reach.fill_room_order", "the read without room was granted before room returned");
  end
  if (reach_join_cluster[0] != 0 || reach_join_cluster[1] != 3 || reach_join_cluster[2] != 4) begin
    check_failed("reach.fill_room_order", $sformatf(
                 "joins of clusters %p, expected 0, 3 and 4", reach_join_cluster));
  end
endtask

task automatic case_reach_fill_room();
  /*verilator no_inline_task*/
  reach_fill_room(1'b0, 9'd220);
  reach_fill_room(1'b1, 9'd221);
endtask
