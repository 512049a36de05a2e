// =============================================================================
// tb_top_ras_phases.svh
// Registers, error recovery, scrubber and resets
// =============================================================================

// =============================================================================
// Registers and constants
// =============================================================================

localparam logic [15:0] REG_SCRUB_CTRL = 16'h010C;
localparam logic [15:0] REG_IRQ_ENABLE = 16'h0304;
localparam logic [15:0] REG_FIRST_ERR_ADDR_LO = 16'h0308;
localparam logic [15:0] REG_FIRST_ERR_ADDR_HI = 16'h030C;
localparam logic [15:0] REG_CE_COUNT = 16'h0314;
localparam logic [15:0] REG_ERRQ_ADDR_LO = 16'h0324;
localparam logic [15:0] REG_ERRQ_ADDR_HI = 16'h0328;
localparam logic [15:0] REG_QUAR_BASE = 16'h0400;

localparam int ACCESS_RO = 0;
localparam int ACCESS_RW = 1;
localparam int ACCESS_W1C = 2;
localparam int ACCESS_CLEAR = 3;
localparam int ACCESS_WO = 4;

localparam int SOURCE_L1_TAG = 0;
localparam int SOURCE_L1_DATA = 1;
localparam int SOURCE_L2_TAG = 2;
localparam int SOURCE_L2_DATA = 3;
localparam int SOURCE_META_TAG = 4;
localparam int SOURCE_META_DATA = 5;
localparam int SOURCE_WBB = 6;
localparam int SOURCE_AXI_READ = 7;
localparam int SOURCE_AXI_WRITE = 8;
localparam int SOURCE_TIMEOUT = 9;
localparam int SOURCE_DECOMP = 10;
localparam int SOURCE_QUARANTINE = 11;
localparam int SOURCE_POISON = 12;
localparam int SOURCE_SCRUB = 13;
localparam int SOURCE_TRANSIT = 14;
localparam int SOURCE_TRANSIT_FATAL = 15;

localparam addr_t INJECT_BASE = 40'h00_9000_0000;
localparam addr_t SCRUB_BASE = 40'h00_A000_0000;
localparam int INJECT_FIRST_SET = 64;
localparam int INJECT_SETS = 448;
localparam int RAS_SURFACE = 0;
localparam int RAS_PITCH = 16;
localparam int RAS_HEIGHT = 16;

// Eight metadata groups of four lines, so that every reserved code of a round
// goes into a line that the metadata cache has not yet fetched
localparam int CORRUPT_SURFACE = 1;
localparam int CORRUPT_PITCH = 64;
localparam int CORRUPT_HEIGHT = 64;
localparam int INJECTOR = 7;
localparam int TIMEOUT_UNITS = 16;
localparam int RECORD_POLL = 64;
localparam int RETRIES = 3;
localparam int MAINT_BUDGET = 200_000;
localparam int WBB_ROWS = 256;

localparam int PENDING_FIND_BUDGET = 20_000;
localparam int STORE_SETTLE = 64;
localparam int WBB_FIND_BUDGET = 4000;

// Write-back buffer entries of each class (memory interface datasheet,
// Section 4.1), and the bound of a case that leaves a request open
localparam int WBB_DATA_ENTRIES = 124;
localparam int WBB_META_ENTRIES = 4;
localparam int RECOVER_BUDGET = 20_000;
localparam int FATAL_BUDGET = 2000;

// Lanes of one cluster, each on three waves of its own
localparam int LANE_DEPTH_MAX = 4;

// A load can be answered from the fill buffer before the line is installed
localparam int L1_INSTALL_WAIT = 32;
localparam int SCRUB_BUDGET = 600_000;

typedef struct {
  logic [15:0] addr;
  int          access;
  logic [31:0] reset;
  logic [31:0] mask;
  string       name;
} reg_t;

typedef struct {
  int    kind;
  int    source;
  int    unit;
  addr_t addr;
  int    match_lsb;
  int    match_msb;
  int    alt_source;
  bit    uncorrected;
  bit    check_severity;
  int    syndrome;
  bit    found;
} injection_t;

typedef struct {
  addr_t       addr;
  logic [31:0] info;
} record_t;

// Injection kinds
typedef enum int {
  INJ_L1_TAG,
  INJ_L1_DATA,
  INJ_L2_TAG_SINGLE,
  INJ_L2_TAG_DOUBLE,
  INJ_L2_DATA_SINGLE_CLEAN,
  INJ_L2_DATA_SINGLE_DIRTY,
  INJ_L2_DATA_DOUBLE_CLEAN,
  INJ_L2_DATA_DOUBLE_DIRTY,
  INJ_META_TAG_SINGLE,
  INJ_META_DATA_SINGLE,
  INJ_META_DATA_DOUBLE,
  INJ_WBB_SINGLE,
  INJ_WBB_DOUBLE,
  INJ_AXI_READ_SLVERR,
  INJ_AXI_READ_DECERR,
  INJ_AXI_WRITE_SLVERR,
  INJ_AXI_WRITE_DECERR,
  INJ_RPOISON,
  INJ_TIMEOUT,
  INJ_META_CORRUPT,
  INJ_META_TAG_DOUBLE,
  INJ_ATOMIC_SLVERR,
  INJ_ATOMIC_DECERR,
  INJ_ATOMIC_POISON,
  INJ_ATOMIC_TIMEOUT,
  INJ_META_FILL_ERROR,
  INJ_META_FILL_TIMEOUT,
  INJ_WRITE_TIMEOUT,
  INJ_RESET_DIRTY_DOUBLE,
  INJ_RESET_READ_TIMEOUT,
  INJ_TRANSIT_SINGLE,
  INJ_TRANSIT_DATA_DOUBLE,
  INJ_TRANSIT_CONTROL_DOUBLE,
  INJ_KINDS
} inject_kind_e;

// Locks of the shared engines, for injections that run side by side. A
// write-back buffer injection holds the AW channel of its port, which would
// time out an atomic on that port, so each port has a lock of its own.
localparam int LOCK_MAINT = 0;
localparam int LOCK_META = 1;
localparam int LOCK_RECORDS = 2;
localparam int LOCK_PORT = 3;
localparam int LOCKS = 7;

int         inject_count        [INJ_KINDS];
bit         errors_verbose;
int         inject_missing      [INJ_KINDS];
bit         clean_block_case    [addr_t];
int         inject_serial;
int         surface_next_block;
bit         surface_block_used  [int];
bit         corrupt_line_used   [addr_t];
bit         traffic_stop;
bit         traffic_pause;
int         silent_count;
int         false_error_count;
injection_t round_injections    [$];
record_t    round_records       [$];
record_t    matched_records     [$];
longint     round_dropped;
longint     total_records;
int         inject_lost;
int         inject_skipped;
int         wbb_long_holds;
bit         lock_held           [LOCKS];
int         record_generation;
int         round_claimed;
int         run_claimed;
int         lanes_running;
int         lane_next;
int         timeout_units = TIMEOUT_UNITS;
bit         transit_on;

// Stalls and bounds in memory timeouts. A timeout kind stalls its read or
// write for three, and an atomic, which is never retried, for two.
function automatic int timeout_cycles(int count);
  return count * timeout_units * 64;
endfunction

// =============================================================================
// Register table, from the register header
// =============================================================================

function automatic void add_reg(ref reg_t regs_list[$], input logic [15:0] addr, int access,
                                logic [31:0] reset, logic [31:0] mask, string name);
  /*verilator no_inline_task*/
  reg_t r;
  r.addr = addr;
  r.access = access;
  r.reset = reset;
  r.mask = mask;
  r.name = name;
  regs_list.push_back(r);
endfunction

function automatic void register_table(ref reg_t regs_list[$]);
  /*verilator no_inline_task*/
  add_reg(regs_list, 16'h0000, ACCESS_RO, 32'h5448_4232, 32'h0, "ID");
  add_reg(regs_list, 16'h0004, ACCESS_RO, 32'h0000_0100, 32'h0, "VERSION");
  add_reg(regs_list, 16'h0008, ACCESS_RO, 32'h0000_0001, 32'h0, "STATUS");
  add_reg(regs_list, 16'h0100, ACCESS_RW, 32'd64, 32'h0000_FFFF, "WCB_IDLE");
  add_reg(regs_list, 16'h0104, ACCESS_RW, 32'd3, 32'h0000_000F, "MEM_RETRY");
  add_reg(regs_list, 16'h0108, ACCESS_RW, 32'h40, 32'h0000_FFFF, "MEM_TIMEOUT");
  add_reg(regs_list, 16'h010C, ACCESS_RW, 32'h0, 32'hFFFF_FF01, "SCRUB_CTRL");
  add_reg(regs_list, 16'h0200, ACCESS_RW, 32'h0, 32'h0000_0F07, "MAINT_CMD");
  add_reg(regs_list, 16'h0204, ACCESS_RW, 32'h0, 32'hFFFF_FF80, "MAINT_START_LO");
  add_reg(regs_list, 16'h0208, ACCESS_RW, 32'h0, 32'h0000_00FF, "MAINT_START_HI");
  add_reg(regs_list, 16'h020C, ACCESS_RW, 32'h0, 32'hFFFF_FF80, "MAINT_END_LO");
  add_reg(regs_list, 16'h0210, ACCESS_RW, 32'h0, 32'h0000_00FF, "MAINT_END_HI");
  add_reg(regs_list, 16'h0214, ACCESS_W1C, 32'h0, 32'h0, "MAINT_STATUS");
  add_reg(regs_list, 16'h0300, ACCESS_W1C, 32'h0, 32'h0, "IRQ_STATUS");
  add_reg(regs_list, 16'h0304, ACCESS_RW, 32'h0, 32'h0000_003F, "IRQ_ENABLE");
  add_reg(regs_list, 16'h0308, ACCESS_RO, 32'h0, 32'h0, "FIRST_ERR_ADDR_LO");
  add_reg(regs_list, 16'h030C, ACCESS_RO, 32'h0, 32'h0, "FIRST_ERR_ADDR_HI");
  add_reg(regs_list, 16'h0310, ACCESS_W1C, 32'h0, 32'h0, "FIRST_ERR_INFO");
  add_reg(regs_list, 16'h0314, ACCESS_CLEAR, 32'h0, 32'h0, "CE_COUNT");
  add_reg(regs_list, 16'h0318, ACCESS_CLEAR, 32'h0, 32'h0, "UE_COUNT");
  add_reg(regs_list, 16'h0320, ACCESS_RO, 32'h0, 32'h0, "ERRQ_STATUS");
  add_reg(regs_list, 16'h0324, ACCESS_RO, 32'h0, 32'h0, "ERRQ_ADDR_LO");
  add_reg(regs_list, 16'h0328, ACCESS_RO, 32'h0, 32'h0, "ERRQ_ADDR_HI");
  add_reg(regs_list, 16'h032C, ACCESS_RO, 32'h0, 32'h0, "ERRQ_INFO");
  add_reg(regs_list, 16'h0330, ACCESS_WO, 32'h0, 32'h0, "ERRQ_POP");
  for (int s = 0; s < 4; s++) begin
    logic [15:0] base;
    base = REG_QUAR_BASE + 16'(s * 256);
    add_reg(regs_list, base, ACCESS_RO, 32'h0, 32'h0, $sformatf("QUAR_VALID(%0d)", s));
    add_reg(regs_list, base + 16'h04, ACCESS_WO, 32'h0, 32'h0, $sformatf("QUAR_CLEAR(%0d)", s));
    for (int i = 0; i < 16; i++) begin
      add_reg(regs_list, base + 16'(16'h80 + 8 * i), ACCESS_RO, 32'h0, 32'h0,
              $sformatf("QUAR_ENTRY_LO(%0d, %0d)", s, i));
      add_reg(regs_list, base + 16'(16'h84 + 8 * i), ACCESS_RO, 32'h0, 32'h0,
              $sformatf("QUAR_ENTRY_HI(%0d, %0d)", s, i));
    end
  end
  for (int n = 0; n < 16; n++) begin
    logic [15:0] base;
    base = REG_SURFACE + 16'(n * 32);
    add_reg(regs_list, base, ACCESS_RW, 32'h0, 32'h0000_0033, $sformatf("SURF_CTRL(%0d)", n));
    add_reg(regs_list, base + 16'h04, ACCESS_RW, 32'h0, 32'hFFFF_0000, $sformatf("SURF_BASE_LO(%0d)", n));
    add_reg(regs_list, base + 16'h08, ACCESS_RW, 32'h0, 32'h0000_00FF, $sformatf("SURF_BASE_HI(%0d)", n));
    add_reg(regs_list, base + 16'h0C, ACCESS_RW, 32'h0, 32'h0FFF_0FFF, $sformatf("SURF_SIZE(%0d)", n));
    add_reg(regs_list, base + 16'h10, ACCESS_RW, 32'h0, 32'hFFFF_FFFF, $sformatf("SURF_CLEAR(%0d)", n));
    add_reg(regs_list, base + 16'h14, ACCESS_RW, 32'h0, 32'hFFFF_FF00, $sformatf("SURF_META_LO(%0d)", n));
    add_reg(regs_list, base + 16'h18, ACCESS_RW, 32'h0, 32'h0000_00FF, $sformatf("SURF_META_HI(%0d)", n));
  end
endfunction

// Addresses between and around the mapped ones
function automatic void unmapped_addresses(ref logic [15:0] list[$]);
  /*verilator no_inline_task*/
  list = '{
      16'h000C,
      16'h00FC,
      16'h0110,
      16'h01FC,
      16'h0218,
      16'h02FC,
      16'h031C,
      16'h0334,
      16'h03FC,
      16'h0408,
      16'h047C,
      16'h0510,
      16'h0880,
      16'h0FFC,
      16'h101C,
      16'h11FC,
      16'h1200,
      16'h2000,
      16'h8000,
      16'hFFFC
  };
endfunction

task automatic expect_named(logic [15:0] addr, logic [31:0] mask, logic [31:0] value, string name);
  /*verilator no_inline_task*/
  logic [31:0] data;
  apb_read(addr, data);
  if ((data & mask) != (value & mask)) begin
    check_fail($sformatf("%s (%04h) reads %08h, expected %08h under mask %08h", name, addr, data,
                         value, mask));
  end
endtask

task automatic sweep_values(ref reg_t regs_list[$], input bit use_reset, logic [31:0] rw_value);
  /*verilator no_inline_task*/
  foreach (regs_list[i]) begin
    if (regs_list[i].access == ACCESS_RW) begin
      expect_named(regs_list[i].addr, 32'hFFFF_FFFF, use_reset ? regs_list[i].reset : (rw_value & regs_list[i].mask),
                   regs_list[i].name);
    end else begin
      expect_named(regs_list[i].addr, 32'hFFFF_FFFF, regs_list[i].reset, regs_list[i].name);
    end
  end
endtask

// Every register's reset value, access type, reserved bits and strobes
task automatic register_access();
  /*verilator no_inline_task*/
  reg_t regs_list[$];
  logic [15:0] unmapped[$];
  logic [31:0] data;
  bit slverr;
  phase = "register access";
  register_table(regs_list);
  sweep_values(regs_list, 1'b1, '0);

  // Ones, then zeros, then each byte alone
  foreach (regs_list[i]) begin
    reg_t r;
    r = regs_list[i];
    case (r.access)
      ACCESS_RW: begin
        apb_write(r.addr, 32'h7FFF_FFFF | (r.addr == REG_MAINT_CMD ? 32'h0 : 32'h8000_0000));
        expect_named(r.addr, 32'hFFFF_FFFF, r.mask, r.name);
        apb_write(r.addr, 32'h0);
        expect_named(r.addr, 32'hFFFF_FFFF, 32'h0, r.name);
        for (int b = 0; b < 4; b++) begin
          logic [31:0] value;
          value = 32'h5A5A_5A5A ^ (32'h0101_0101 << b);
          if (r.addr == REG_MAINT_CMD) value[31] = 1'b0;
          apb_write(r.addr, value, 4'(1 << b));
          expect_named(r.addr, 32'hFFFF_FFFF, value & r.mask & (32'hFF << (8 * b)), r.name);
          apb_write(r.addr, 32'h0);
        end
        apb_write(r.addr, r.reset);
      end
      ACCESS_RO, ACCESS_W1C, ACCESS_CLEAR: begin
        apb_write(r.addr, ~r.reset & ((r.addr == 16'h0310) ? 32'h7FFF_FFFF : 32'hFFFF_FFFF));
        expect_named(r.addr, 32'hFFFF_FFFF, r.reset, r.name);
      end
      default: ;
    endcase
  end
  sweep_values(regs_list, 1'b1, '0);

  // Unmapped addresses complete with PSLVERR and change nothing
  unmapped_addresses(unmapped);
  foreach (regs_list[i]) begin
    if (regs_list[i].access != ACCESS_RW) continue;
    apb_write(regs_list[i].addr, 32'hA5C3_96E1 & ((regs_list[i].addr == REG_MAINT_CMD) ?
                                                   32'h7FFF_FFFF : 32'hFFFF_FFFF));
  end
  foreach (unmapped[i]) begin
    u_apb.read(unmapped[i], data, slverr);
    if (!slverr) check_fail($sformatf("read of unmapped %04h without PSLVERR", unmapped[i]));
    u_apb.write(unmapped[i], 32'hFFFF_FFFF, 4'hF, slverr);
    if (!slverr) check_fail($sformatf("write of unmapped %04h without PSLVERR", unmapped[i]));
    u_apb.write(unmapped[i], 32'h0, 4'h0, slverr);
    if (!slverr) check_fail($sformatf("empty write of unmapped %04h without PSLVERR", unmapped[i]));
  end
  sweep_values(regs_list, 1'b0, 32'hA5C3_96E1);
  foreach (regs_list[i]) if (regs_list[i].access == ACCESS_RW) apb_write(regs_list[i].addr, regs_list[i].reset);
  sweep_values(regs_list, 1'b1, '0);
endtask

// Entry n of the surface regs_list holds distinct values, read back whole
task automatic surface_readback();
  /*verilator no_inline_task*/
  logic [31:0] values[16][7];
  logic [31:0] masks[7];
  phase = "surface regs_list";
  masks = '{32'h0000_0033, 32'hFFFF_0000, 32'h0000_00FF, 32'h0FFF_0FFF, 32'hFFFF_FFFF,
            32'hFFFF_FF00, 32'h0000_00FF};
  for (int n = 0; n < 16; n++) begin
    for (int r = 0; r < 7; r++) begin
      values[n][r] = $urandom & masks[r];
      apb_write(REG_SURFACE + 16'(n * 32 + 4 * r), values[n][r] | ($urandom & ~masks[r]));
    end
  end

  // Control last, with format 3 so that no surface is enabled
  for (int n = 0; n < 16; n++) begin
    values[n][0] = 32'h31 | ($urandom & 32'h2);
    apb_write(REG_SURFACE + 16'(n * 32), values[n][0]);
  end
  for (int n = 0; n < 16; n++) begin
    for (int r = 0; r < 7; r++) begin
      logic [31:0] data;
      apb_read(REG_SURFACE + 16'(n * 32 + 4 * r), data);
      if ((r > 0) && ((data & masks[r]) != values[n][r])) begin
        check_fail($sformatf("surface %0d register %0d reads %08h, wrote %08h", n, r, data,
                             values[n][r]));
      end
      if ((r > 0) && ((data & ~masks[r]) != 0)) begin
        check_fail($sformatf("surface %0d register %0d reserved bits read %08h", n, r, data));
      end
      if ((r == 0) && (data != values[n][0])) begin
        check_fail($sformatf("surface %0d control reads %08h, wrote %08h", n, data, values[n][0]));
      end
    end
  end
  for (int n = 0; n < 16; n++) begin
    apb_write(REG_SURFACE + 16'(n * 32), 32'h0);
    for (int r = 1; r < 7; r++) apb_write(REG_SURFACE + 16'(n * 32 + 4 * r), 32'h0);
  end
endtask

// =============================================================================
// Backdoor location of a line in each array
// =============================================================================

`include "tb_top_backdoor.svh"

function automatic int l2_bank_of(logic [8:0] set);
  return int'(set[1:0] ^ set[3:2] ^ set[5:4] ^ set[7:6] ^ {1'b0, set[8]});
endfunction

// Way of the L2 entry that holds the line, or -1
function automatic int l2_find_way(addr_t addr);
  /*verilator no_inline_task*/
  logic [8:0] set;
  logic [21:0] tag;
  set = addr[18:10];
  tag = {addr[39:19], addr[7]};
  for (int way = 0; way < 16; way++) begin
    logic [L2_TAG_CODED_W-1:0] entry;
    entry = l2_tag_peek(int'(slice_of(addr)), l2_bank_of(set), way, int'(set[8:2]));
    if ((entry[21:0] == tag) && ((entry[25:22] != 0) || entry[37])) return way;
  end
  return -1;
endfunction

// Flip one or two bits of one codeword
function automatic logic [71:0] flip_mask(int width, bit two);
  /*verilator no_inline_task*/
  logic [71:0] mask;
  int first;
  int second;
  mask = '0;
  first = $urandom_range(width - 1);
  mask[first] = 1'b1;
  if (two) begin
    second = $urandom_range(width - 2);
    if (second >= first) second++;
    mask[second] = 1'b1;
  end
  return mask;
endfunction

function automatic bit l2_tag_inject(addr_t addr, bit two);
  /*verilator no_inline_task*/
  int way;
  logic [8:0] set;
  set = addr[18:10];
  way = l2_find_way(addr);
  if (way < 0) return 1'b0;
  l2_tag_poke(int'(slice_of(addr)), l2_bank_of(set), way, int'(set[8:2]),
              l2_tag_peek(int'(slice_of(addr)), l2_bank_of(set), way, int'(set[8:2])) ^
              flip_mask(L2_TAG_CODED_W, two)[L2_TAG_CODED_W-1:0]);
  return 1'b1;
endfunction

// The 64-bit word of the address, in bank {way[0], A[6]} at row {set, way[3:1]}
function automatic bit l2_data_inject(addr_t addr, bit two);
  /*verilator no_inline_task*/
  int way;
  int bank;
  int row;
  logic [8:0] set;
  set = addr[18:10];
  way = l2_find_way(addr);
  if (way < 0) return 1'b0;
  bank = 2 * (way % 2) + int'(addr[6]);
  row = int'(set) * 8 + way / 2;
  l2_data_poke(int'(slice_of(addr)), bank, int'(addr[5:3]), row,
               l2_data_peek(int'(slice_of(addr)), bank, int'(addr[5:3]), row) ^
               flip_mask(L2_WORD_W, two));
  return 1'b1;
endfunction

function automatic int l1_find_way(int c, addr_t addr);
  /*verilator no_inline_task*/
  for (int way = 0; way < 8; way++) begin
    logic [L1_TAG_W-1:0] entry;
    entry = l1_tag_peek(c, way, int'(addr[11:7]));
    if (l1_valid(c, way, int'(addr[11:7])) && (entry[27:0] == addr[39:12])) return way;
  end
  return -1;
endfunction

function automatic bit l1_inject(int c, addr_t addr, bit tag);
  /*verilator no_inline_task*/
  int way;
  way = l1_find_way(c, addr);
  if (way < 0) return 1'b0;
  if (tag) l1_tag_flip(c, way, int'(addr[11:7]), $urandom_range(L1_TAG_W - 1));
  else l1_data_flip(c, way, int'(addr[11:6]), $urandom_range(L1_DATA_W - 1));
  return 1'b1;
endfunction

// Metadata line: set A[13:8], tag {A[39:14], A[7:6]} in entry bits 29:2
function automatic int meta_find_way(addr_t line);
  /*verilator no_inline_task*/
  for (int way = 0; way < 4; way++) begin
    logic [META_TAG_W-1:0] entry;
    entry = meta_tag_peek(int'(line[7:6]), way, int'(line[13:8]));
    if (entry[0] && (entry[29:2] == {line[39:14], line[7:6]})) return way;
  end
  return -1;
endfunction

// Data flips go into the given word, which the probe reads
function automatic bit meta_inject(addr_t line, int word, bit data, bit two);
  /*verilator no_inline_task*/
  int way;
  logic [71:0] mask;
  way = meta_find_way(line);
  if (way < 0) return 1'b0;
  if (!data) begin
    mask = flip_mask(META_TAG_W, two);
    for (int b = 0; b < META_TAG_W; b++) if (mask[b]) meta_tag_flip(int'(line[7:6]), way, int'(line[13:8]), b);
    return 1'b1;
  end
  mask = flip_mask(L2_WORD_W, two);
  for (int b = 0; b < L2_WORD_W; b++) begin
    if (mask[b]) meta_data_flip(int'(line[7:6]), word, int'(line[13:8]) * 4 + way, b);
  end
  return 1'b1;
endfunction

logic [WBB_ROW_W-1:0] wbb_snapshot[WBB_ROWS];

// Data of one 64-byte half of a line under a write-back buffer injection.
// Every word holds its own address and the injection serial, so no other
// line in the buffer can hold the same half.
function automatic chunk_t wbb_half_data(addr_t line, int half, int serial);
  chunk_t data;
  for (int w = 0; w < 8; w++) begin
    data[64*w+:64] = {24'(serial), line + addr_t'(64 * half + 8 * w)};
  end
  return data;
endfunction

// First row written since the snapshot that holds either half of the line, or
// -1
function automatic int wbb_find_row(int slice, addr_t line, int serial);
  /*verilator no_inline_task*/
  for (int r = 0; r < WBB_ROWS; r++) begin
    logic [WBB_ROW_W-1:0] value;
    value = wbb_peek(slice, r);
    if (value == wbb_snapshot[r]) continue;
    for (int half = 0; half < 2; half++) begin
      if (value[511:0] == wbb_half_data(line, half, serial)) return r;
    end
  end
  return -1;
endfunction

// =============================================================================
// Memory faults
// =============================================================================

task automatic mem_error(addr_t addr, bit is_write, int count, logic [1:0] resp);
  /*verilator no_inline_task*/
  case (port_of(
      addr
  ))
    2'd0: g_port[0].u_mem.inject_error(addr, is_write, count, resp);
    2'd1: g_port[1].u_mem.inject_error(addr, is_write, count, resp);
    2'd2: g_port[2].u_mem.inject_error(addr, is_write, count, resp);
    default: g_port[3].u_mem.inject_error(addr, is_write, count, resp);
  endcase
endtask

function automatic void mem_poison(addr_t addr);
  /*verilator no_inline_task*/
  case (port_of(
      addr
  ))
    2'd0: g_port[0].u_mem.backdoor_set_poison(addr, 1'b1);
    2'd1: g_port[1].u_mem.backdoor_set_poison(addr, 1'b1);
    2'd2: g_port[2].u_mem.backdoor_set_poison(addr, 1'b1);
    default: g_port[3].u_mem.backdoor_set_poison(addr, 1'b1);
  endcase
endfunction

// Reads of the line wait at memory until released
task automatic mem_hold_read(addr_t addr, bit hold);
  /*verilator no_inline_task*/
  case ({
    port_of(addr), hold
  })
    3'b00_1: g_port[0].u_mem.hold_read(addr);
    3'b01_1: g_port[1].u_mem.hold_read(addr);
    3'b10_1: g_port[2].u_mem.hold_read(addr);
    3'b11_1: g_port[3].u_mem.hold_read(addr);
    3'b00_0: g_port[0].u_mem.release_read(addr);
    3'b01_0: g_port[1].u_mem.release_read(addr);
    3'b10_0: g_port[2].u_mem.release_read(addr);
    default: g_port[3].u_mem.release_read(addr);
  endcase
endtask

function automatic bit mem_poisoned(addr_t addr);
  /*verilator no_inline_task*/
  case (port_of(
      addr
  ))
    2'd0: return g_port[0].u_mem.backdoor_get_poison(addr);
    2'd1: return g_port[1].u_mem.backdoor_get_poison(addr);
    2'd2: return g_port[2].u_mem.backdoor_get_poison(addr);
    default: return g_port[3].u_mem.backdoor_get_poison(addr);
  endcase
endfunction

// =============================================================================
// Locks
// =============================================================================

// The simulator runs one process at a time, so a test and set with no time
// between them cannot be interleaved
task automatic lock_take(int id);
  while (lock_held[id]) @(posedge clk);
  lock_held[id] = 1'b1;
endtask

function automatic void lock_give(int id);
  lock_held[id] = 1'b0;
endfunction

// =============================================================================
// Error log over APB
// =============================================================================

// Every record in the queue is read and popped
task automatic drain_records();
  /*verilator no_inline_task*/
  logic [31:0] status;
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] info;
  lock_take(LOCK_RECORDS);
  apb_read(REG_ERRQ_STATUS, status);
  round_dropped += longint'(status[31:16]);
  for (int i = 0; i < int'(status[5:0]); i++) begin
    record_t r;
    apb_read(REG_ERRQ_ADDR_LO, low);
    apb_read(REG_ERRQ_ADDR_HI, high);
    apb_read(REG_ERRQ_INFO, info);
    if (!info[31]) check_fail($sformatf("ERRQ_INFO %08h without valid, %0d records queued", info,
                                        status[5:0]));
    r.addr = {high[7:0], low};
    r.info = info;
    if (errors_verbose) begin
      $display("[%0d] record source %0d unit %0d address %010h uncorrected %0b", cycle, info[27:24],
               info[19:16], r.addr, info[30]);
    end
    round_records.push_back(r);
    apb_write(REG_ERRQ_POP, 32'h1, 4'h1);
  end
  if (status[31:16] != 0) begin
    apb_write(REG_ERRQ_POP, 32'h1, 4'h1);
  end
  lock_give(LOCK_RECORDS);
endtask

// Drains the queue while injections run, so that records from several lanes
// never fill it
task automatic record_poll();
  int generation;
  generation = record_generation;
  forever begin
    wait_cycles(RECORD_POLL);
    if (generation != record_generation) break;
    drain_records();
  end
endtask

function automatic void expect_record(int kind, int source, int unit, addr_t addr, int lsb,
                                      int msb, bit check_severity, bit uncorrected,
                                      int alt_source = -1, int syndrome = -1);
  /*verilator no_inline_task*/
  injection_t e;
  e.kind = kind;
  e.source = source;
  e.alt_source = alt_source;
  e.unit = unit;
  e.addr = addr;
  e.match_lsb = lsb;
  e.match_msb = msb;
  e.check_severity = check_severity;
  e.uncorrected = uncorrected;
  e.syndrome = syndrome;
  e.found = 1'b0;
  round_injections.push_back(e);
  inject_count[kind]++;
endfunction

function automatic bit address_match(addr_t a, addr_t b, int lsb, int msb);
  for (int i = lsb; i <= msb; i++) if (a[i] != b[i]) return 1'b0;
  return 1'b1;
endfunction

// Each injection of the round must have a record of its source, unit and address
task automatic match_records();
  /*verilator no_inline_task*/
  logic [31:0] ce;
  logic [31:0] ue;
  bit matched[int];
  drain_records();
  apb_read(REG_CE_COUNT, ce);
  apb_read(REG_UE_COUNT, ue);
  if (longint'(ce) + longint'(ue) != longint'(round_records.size()) + round_dropped) begin
    check_fail($sformatf("CE_COUNT %0d and UE_COUNT %0d against %0d records and %0d dropped", ce,
                         ue, round_records.size(), round_dropped));
  end
  if (round_dropped != 0) check_fail($sformatf("%0d error records dropped", round_dropped));
  foreach (round_injections[i]) begin
    injection_t e;
    e = round_injections[i];
    foreach (round_records[j]) begin
      record_t r;
      r = round_records[j];
      if (((int'(r.info[27:24]) == e.source) || (int'(r.info[27:24]) == e.alt_source)) &&
          (int'(r.info[19:16]) == e.unit) &&
          address_match(r.addr, e.addr, e.match_lsb, e.match_msb) &&
          ((e.syndrome < 0) || (int'(r.info[7:0]) == e.syndrome)) &&
          (!e.check_severity || (r.info[30] == e.uncorrected))) begin
        e.found = 1'b1;
        matched[j] = 1'b1;
      end
    end
    if (!e.found) begin
      string name;
      string text;
      name = "errors.unlogged";
      if ((e.kind == INJ_L2_DATA_DOUBLE_CLEAN) && clean_block_case.exists(e.addr & ~addr_t'(255))) begin
        name = "errors.clean_block.unlogged";
      end
      text = $sformatf("injection kind %0d at %010h (source %0d, unit %0d) has no record among %0d",
                       e.kind, e.addr, e.source, e.unit, round_records.size());
      inject_missing[e.kind]++;
      if (inject_missing[e.kind] <= 4) check_failed(name, text);
      else check_errors.push_back({name, ": ", text});
    end
  end

  // Records that match no injection show what a missing one looks like
  foreach (round_records[j]) begin
    if (!matched.exists(j)) begin
      $display("UNMATCHED RECORD source %0d unit %0d address %010h uncorrected %0b info %08h",
               round_records[j].info[27:24], round_records[j].info[19:16], round_records[j].addr,
               round_records[j].info[30], round_records[j].info);
    end
  end
  total_records += longint'(round_records.size());
  matched_records = round_records;
  round_injections.delete();
  round_records.delete();
  round_dropped = 0;
  apb_write(REG_CE_COUNT, 32'h0);
  apb_write(REG_UE_COUNT, 32'h0);
  apb_write(REG_FIRST_ERR_INFO, 32'h8000_0000);
  apb_write(REG_IRQ_STATUS, 32'h1F);
endtask

// =============================================================================
// Quarantine
// =============================================================================

// Index of the entry of a slice that names the address, or -1
task automatic quarantine_find(addr_t addr, bit set_entry, output int index, output bit whole);
  /*verilator no_inline_task*/
  logic [31:0] valid;
  logic [15:0] base;
  base = REG_QUAR_BASE + 16'(int'(slice_of(addr)) * 256);
  apb_read(base, valid);
  whole = valid[31];
  index = -1;
  for (int i = 0; i < 16; i++) begin
    logic [31:0] low;
    logic [31:0] high;
    if (!valid[i]) continue;
    apb_read(base + 16'(16'h80 + 8 * i), low);
    apb_read(base + 16'(16'h84 + 8 * i), high);
    if (set_entry && low[0] && (low[18:10] == addr[18:10])) index = i;
    if (!set_entry && !low[0] && ({high[7:0], low[31:7]} == addr[39:7])) index = i;
    if (!set_entry && !low[0] && low[1] && ({high[7:0], low[31:8]} == addr[39:8])) index = i;
  end
endtask

task automatic quarantine_clear_all();
  /*verilator no_inline_task*/
  for (int s = 0; s < 4; s++) apb_write(REG_QUAR_BASE + 16'(s * 256) + 16'h04, 32'h8000_FFFF);
endtask

// Clears only the entry of the address, which leaves the entries of other
// injections in place
task automatic quarantine_take(addr_t addr, bit set_entry, output bit found);
  int index;
  bit whole;
  quarantine_find(addr, set_entry, index, whole);
  found = (index >= 0);
  if (found) apb_write(REG_QUAR_BASE + 16'(int'(slice_of(addr)) * 256) + 16'h04, 32'(1) << index);
endtask

// Source of an uncorrected record of the slice that explains a quarantine
// entry, or -1. A set entry needs an L2 tag record of its set, a line or block
// entry a failed memory response of its line or block, and the whole-slice
// state a quarantine record.
function automatic int quarantine_cause(int slice, logic [31:0] low, logic [31:0] high,
                                        bit whole_slice);
  /*verilator no_inline_task*/
  addr_t entry;
  entry = {high[7:0], low[31:7], 7'd0};
  foreach (matched_records[j]) begin
    record_t r;
    int source;
    r = matched_records[j];
    source = int'(r.info[27:24]);
    if (!r.info[30] || (int'(r.info[19:16]) != slice)) continue;
    if (whole_slice) begin
      if (source == SOURCE_QUARANTINE) return source;
    end else if (low[0]) begin
      if ((source == SOURCE_L2_TAG) && (r.addr[18:10] == low[18:10])) return source;
    end else if ((source == SOURCE_AXI_READ) || (source == SOURCE_AXI_WRITE) ||
                 (source == SOURCE_TIMEOUT) || (source == SOURCE_POISON)) begin
      if (low[1] && (r.addr[39:8] == entry[39:8])) return source;
      if (!low[1] && (r.addr[39:7] == entry[39:7])) return source;
    end
  end
  return -1;
endfunction

// Entries that no injection took are reported and cleared at the end of a
// round. Each must be explained by an uncorrected record of the round, and
// records logged after the match are read first.
task automatic quarantine_sweep();
  /*verilator no_inline_task*/
  for (int s = 0; s < 4; s++) begin
    logic [31:0] valid;
    logic [15:0] base;
    base = REG_QUAR_BASE + 16'(s * 256);
    apb_read(base, valid);
    if (valid == 0) continue;
    $display("[%0d] QUARANTINE LEFT slice %0d valid %08h", cycle, s, valid);
    drain_records();
    foreach (round_records[j]) matched_records.push_back(round_records[j]);
    total_records += longint'(round_records.size());
    round_records.delete();
    round_dropped = 0;
    for (int i = 0; i < 16; i++) begin
      logic [31:0] low;
      logic [31:0] high;
      int cause;
      string what;
      if (!valid[i]) continue;
      apb_read(base + 16'(16'h80 + 8 * i), low);
      apb_read(base + 16'(16'h84 + 8 * i), high);
      what = low[0] ? "set" : (low[1] ? "block" : "line");
      cause = quarantine_cause(s, low, high, 1'b0);
      if (cause < 0) begin
        check_failed("errors.quarantine_unexplained", $sformatf(
                     "quarantine entry %0d of slice %0d (%s %010h) has no uncorrected record of its %s",
                     i, s, what, {high[7:0], low[31:7], 7'd0}, what));
      end else begin
        $display("[%0d] QUARANTINE LEFT slice %0d entry %0d %s %010h, logged as source %0d", cycle,
                 s, i, what, {high[7:0], low[31:7], 7'd0}, cause);
      end
    end
    if (valid[31] && (quarantine_cause(s, 32'h0, 32'h0, 1'b1) < 0)) begin
      check_failed("errors.quarantine_unexplained", $sformatf(
                   "slice %0d quarantined whole without a quarantine record", s));
    end
    apb_write(base + 16'h04, 32'h8000_FFFF);
  end
endtask

// =============================================================================
// Maintenance with a budget
// =============================================================================

task automatic maint_range(int op, addr_t start, addr_t stop, output bit done,
                           output bit write_failed);
  /*verilator no_inline_task*/
  logic [31:0] data;
  longint begun;
  lock_take(LOCK_MAINT);
  apb_write(REG_MAINT_START_LO, {start[31:7], 7'd0});
  apb_write(REG_MAINT_START_HI, {24'd0, start[39:32]});
  apb_write(REG_MAINT_END_LO, {stop[31:7], 7'd0});
  apb_write(REG_MAINT_END_HI, {24'd0, stop[39:32]});
  apb_write(REG_MAINT_CMD, 32'h8000_0000 | 32'(op));
  begun = cycle;
  data = '0;
  while (!data[1] && (cycle - begun < MAINT_BUDGET)) begin
    apb_read(REG_MAINT_STATUS, data);
    last_progress = cycle;
  end
  done = data[1];
  write_failed = data[2];
  if (!done) begin
    check_fail($sformatf("maintenance command %0d on %010h not done in %0d cycles", op, start,
                         MAINT_BUDGET));
    lock_give(LOCK_MAINT);
    return;
  end
  apb_write(REG_MAINT_STATUS, 32'h6);
  apb_write(REG_IRQ_STATUS, 32'h8);
  lock_give(LOCK_MAINT);
endtask

// =============================================================================
// Interrupts, error log and quarantine over APB
// =============================================================================

task automatic expect_irq(bit value, string what);
  /*verilator no_inline_task*/
  wait_cycles(2);
  if (irq !== value) check_fail($sformatf("irq is %0b %s", irq, what));
endtask

// A fresh agent line of the injector, away from the sets of the random pool
function automatic addr_t inject_line(int serial);
  /*verilator no_inline_task*/
  addr_t a;
  int set;
  set = INJECT_FIRST_SET + (serial % INJECT_SETS);
  a = INJECT_BASE + (addr_t'(serial / INJECT_SETS) << 19) + (addr_t'(set) << 10);
  a[9:7] = 3'($urandom_range(7));
  return a;
endfunction

function automatic addr_t inject_line_in_slice(int serial, int slice);
  /*verilator no_inline_task*/
  addr_t a;
  a = inject_line(serial);
  a[9:8] = 2'(slice) ^ slice_of(a & ~addr_t'(40'h300));
  return a;
endfunction

task automatic load_line_clean(int c, addr_t line);
  /*verilator no_inline_task*/
  int uid;
  uid = zb_read(c, 2, line);
  zb_wait(c, uid);
endtask

task automatic store_line_dirty(int c, addr_t line, int wave = 1);
  /*verilator no_inline_task*/
  store_line(c, wave, line, 8'($urandom), MTYPE_AGENT);
  fence_wait(c, wave, SCOPE_AGENT, 2);
endtask

// Error response of a back-end chunk read; the model checks any data
task automatic probe_chunk(int c, addr_t addr, output bit err);
  /*verilator no_inline_task*/
  int uid;
  uid = zb_read(c, 1, (addr >> 6) << 6);
  zb_wait(c, uid);
  err = zb_error(c, uid);
endtask

task automatic probe_load(int c, addr_t addr, output bit err, input int scope = SCOPE_AGENT,
                          int wave = 2);
  /*verilator no_inline_task*/
  int uid;
  uid = core_load(c, wave, (addr >> 6) << 6, MTYPE_AGENT, scope);
  core_wait(c, uid);
  err = core_err(c, uid);
endtask

task automatic error_registers();
  /*verilator no_inline_task*/
  logic [31:0] data;
  logic [31:0] status;
  addr_t line;
  bit err;
  bit whole;
  int index;
  phase = "error registers";
  apb_write(REG_IRQ_ENABLE, 32'h1F);
  expect_irq(1'b0, "with every status bit clear");

  // Maintenance done
  begin
    bit done;
    bit failed;
    maint_range(4, 0, 0, done, failed);
    if (done) begin
      longint begun;
      apb_write(REG_MAINT_CMD, 32'h8000_0004);
      begun = cycle;
      data = '0;
      while (!data[1] && (cycle - begun < MAINT_BUDGET)) apb_read(REG_MAINT_STATUS, data);
      expect_named(REG_IRQ_STATUS, 32'h8, 32'h8, "IRQ_STATUS after invalidate all");
      expect_irq(1'b1, "with maintenance done enabled");
      apb_write(REG_IRQ_ENABLE, 32'h17);
      expect_irq(1'b0, "with maintenance done disabled");
      apb_write(REG_IRQ_ENABLE, 32'h1F);
      apb_write(REG_IRQ_STATUS, 32'h8);
      apb_write(REG_MAINT_STATUS, 32'h6);
      expect_named(REG_IRQ_STATUS, 32'h1F, 32'h0, "IRQ_STATUS after clear");
      expect_named(REG_MAINT_STATUS, 32'h7, 32'h0, "MAINT_STATUS after clear");
      expect_irq(1'b0, "after the clear");
    end
  end

  // One corrected L1 data parity error, seen in every view
  line = inject_line(inject_serial);
  load_wait(0, 0, line, MTYPE_AGENT, data, SCOPE_WG);
  wait_cycles(L1_INSTALL_WAIT);
  if (!l1_inject(0, line, 1'b0)) check_fail($sformatf("line %010h not found in the L1", line));
  probe_load(0, line, err, SCOPE_WG);
  if (err) check_fail("L1 parity error reached the client");
  inject_serial++;
  wait_cycles(8);
  expect_named(REG_CE_COUNT, 32'hFFFF_FFFF, 32'h1, "CE_COUNT after one parity error");
  expect_named(REG_UE_COUNT, 32'hFFFF_FFFF, 32'h0, "UE_COUNT after one parity error");
  expect_named(REG_IRQ_STATUS, 32'h1F, 32'h1, "IRQ_STATUS after one parity error");
  expect_irq(1'b1, "with a corrected error");
  expect_named(REG_FIRST_ERR_INFO, 32'hCF0F_0000, 32'h8108_0000, "FIRST_ERR_INFO");
  expect_named(REG_FIRST_ERR_ADDR_LO, 32'hFFFF_FF80, line[31:0], "FIRST_ERR_ADDR_LO");
  expect_named(REG_FIRST_ERR_ADDR_HI, 32'hFFFF_FFFF, {24'd0, line[39:32]}, "FIRST_ERR_ADDR_HI");
  expect_named(REG_ERRQ_STATUS, 32'hFFFF_FFFF, 32'h1, "ERRQ_STATUS with one record");
  expect_named(REG_ERRQ_INFO, 32'hCF0F_0000, 32'h8108_0000, "ERRQ_INFO");
  expect_named(REG_ERRQ_ADDR_LO, 32'hFFFF_FF80, line[31:0], "ERRQ_ADDR_LO");
  apb_write(REG_ERRQ_POP, 32'h0, 4'h2);
  expect_named(REG_ERRQ_STATUS, 32'hFFFF_FFFF, 32'h0, "ERRQ_STATUS after the pop");
  expect_named(REG_ERRQ_INFO, 32'hFFFF_FFFF, 32'h0, "ERRQ_INFO of an empty queue");
  expect_named(REG_ERRQ_ADDR_LO, 32'hFFFF_FFFF, 32'h0, "ERRQ_ADDR_LO of an empty queue");
  expect_named(REG_ERRQ_ADDR_HI, 32'hFFFF_FFFF, 32'h0, "ERRQ_ADDR_HI of an empty queue");
  apb_write(REG_FIRST_ERR_INFO, 32'h8000_0000, 4'h7);
  expect_named(REG_FIRST_ERR_INFO, 32'h8000_0000, 32'h8000_0000, "FIRST_ERR_INFO, strobe 3 clear");
  apb_write(REG_FIRST_ERR_INFO, 32'h8000_0000, 4'h8);
  expect_named(REG_FIRST_ERR_INFO, 32'hFFFF_FFFF, 32'h0, "FIRST_ERR_INFO after the clear");
  apb_write(REG_CE_COUNT, 32'h0, 4'h4);
  expect_named(REG_CE_COUNT, 32'hFFFF_FFFF, 32'h0, "CE_COUNT after the clear");
  apb_write(REG_IRQ_STATUS, 32'h1);
  expect_irq(1'b0, "after the corrected status is cleared");

  // Overflow of the record queue: 40 errors, 32 kept and 8 dropped
  for (int i = 0; i < 40; i++) begin
    line = inject_line(inject_serial);
    inject_serial++;
    load_wait(0, 0, line, MTYPE_AGENT, data, SCOPE_WG);
    wait_cycles(L1_INSTALL_WAIT);
    if (!l1_inject(0, line, 1'b0)) check_fail($sformatf("line %010h not found in the L1", line));
    probe_load(0, line, err, SCOPE_WG);
  end
  wait_cycles(8);
  expect_named(REG_CE_COUNT, 32'hFFFF_FFFF, 32'd40, "CE_COUNT after 40 parity errors");
  expect_named(REG_ERRQ_STATUS, 32'hFFFF_FFFF, 32'h0008_0020, "ERRQ_STATUS after 40 errors");
  expect_named(REG_IRQ_STATUS, 32'h1F, 32'h5, "IRQ_STATUS after the overflow");
  for (int i = 0; i < 32; i++) apb_write(REG_ERRQ_POP, 32'h1);
  expect_named(REG_ERRQ_STATUS, 32'hFFFF_FFFF, 32'h0008_0000, "ERRQ_STATUS after 32 pops");
  apb_write(REG_ERRQ_POP, 32'h1);
  expect_named(REG_ERRQ_STATUS, 32'hFFFF_FFFF, 32'h0, "ERRQ_STATUS after a pop of the empty queue");
  apb_write(REG_IRQ_STATUS, 32'h5);
  apb_write(REG_CE_COUNT, 32'h0);
  apb_write(REG_FIRST_ERR_INFO, 32'h8000_0000);

  // Uncorrected: a read that fails after every retry
  line = inject_line(inject_serial);
  inject_serial++;
  model.taint_line(line);
  mem_error(line, 1'b0, RETRIES + 1, 2'b10);
  probe_load(0, line, err);
  if (!err) check_fail($sformatf("read of %010h failing every retry returned no error", line));
  wait_cycles(8);

  // Each failed attempt may leave a record, so only the final one is required
  apb_read(REG_UE_COUNT, data);
  if (data == 0) check_fail("UE_COUNT is 0 after a read that failed every retry");
  expect_named(REG_IRQ_STATUS, 32'h2, 32'h2, "IRQ_STATUS after a failed read");
  expect_named(REG_FIRST_ERR_INFO, 32'h8F00_0000, 32'h8700_0000, "FIRST_ERR_INFO of a failed read");
  expect_named(REG_FIRST_ERR_ADDR_LO, 32'hFFFF_FF80, line[31:0], "FIRST_ERR_ADDR_LO of a failed read");
  drain_records();
  err = 1'b0;
  foreach (round_records[i]) begin
    if ((round_records[i].info[30:24] == 7'h47) && ((round_records[i].addr >> 7) == (line >> 7))) begin
      err = 1'b1;
    end
  end
  if (!err) check_fail($sformatf("no uncorrected AXI read record for %010h", line));
  round_records.delete();
  round_dropped = 0;
  apb_write(REG_IRQ_STATUS, 32'h3);
  apb_write(REG_UE_COUNT, 32'h0);
  apb_write(REG_CE_COUNT, 32'h0);
  apb_write(REG_FIRST_ERR_INFO, 32'h8000_0000);

  // Quarantine: set entries from tag double-bit errors, then a whole slice
  phase = "quarantine registers";
  for (int i = 0; i < 17; i++) begin
    line = inject_line_in_slice(inject_serial, 2);
    inject_serial++;
    load_line_clean(0, line);
    model.taint_set(line);
    if (!l2_tag_inject(line, 1'b1)) begin
      check_fail($sformatf("line %010h not found in the L2 tags", line));
      continue;
    end
    probe_chunk(0, line, err);
    if (i < 16) begin
      quarantine_find(line, 1'b1, index, whole);
      if (index < 0) check_fail($sformatf("no set entry for %010h after a tag double-bit", line));
      if (!err) check_fail($sformatf("read of %010h in a quarantined set returned no error", line));
    end
  end
  model.taint_slice(line);
  expect_named(REG_QUAR_BASE + 16'h0200, 32'h8000_0000, 32'h8000_0000,
               "QUAR_VALID(2) after 17 set entries");
  expect_named(REG_STATUS, 32'hF0, 32'h40, "STATUS with slice 2 quarantined whole");
  expect_named(REG_IRQ_STATUS, 32'h10, 32'h10, "IRQ_STATUS after the quarantine overflow");
  probe_chunk(0, inject_line_in_slice(inject_serial, 2), err);
  inject_serial++;
  if (!err) check_fail("a miss to a slice quarantined whole returned no error");
  apb_write(REG_QUAR_BASE + 16'h0204, 32'h0000_0001);
  apb_read(REG_QUAR_BASE + 16'h0200, status);
  if (status[0]) check_fail("QUAR_CLEAR bit 0 left entry 0 valid");
  apb_write(REG_QUAR_BASE + 16'h0204, 32'h8000_0000);
  expect_named(REG_QUAR_BASE + 16'h0200, 32'hFFFF_FFFF, 32'h0, "QUAR_VALID(2) after the clear");
  expect_named(REG_STATUS, 32'hF0, 32'h0, "STATUS after the quarantine clear");
  for (int i = 0; i < 16; i++) begin
    expect_named(REG_QUAR_BASE + 16'h0280 + 16'(8 * i), 32'hFFFF_FFFF, 32'h0,
                 "QUAR_ENTRY_LO after the clear");
  end
  apb_write(REG_IRQ_STATUS, 32'h1F);
  apb_write(REG_UE_COUNT, 32'h0);
  apb_write(REG_CE_COUNT, 32'h0);
  drain_records();
  round_records.delete();
  round_dropped = 0;
  apb_write(REG_FIRST_ERR_INFO, 32'h8000_0000);
  apb_write(REG_IRQ_ENABLE, 32'h0);
endtask

// =============================================================================
// Error injection
// =============================================================================

function automatic inject_kind_e random_kind();
  /*verilator no_inline_task*/
  int pick;
  if (transit_on && ($urandom_range(99) < 8)) begin
    return $urandom_range(1) ? INJ_TRANSIT_SINGLE : INJ_TRANSIT_DATA_DOUBLE;
  end
  pick = $urandom_range(99);
  if (pick < 6) return INJ_L1_TAG;
  if (pick < 12) return INJ_L1_DATA;
  if (pick < 18) return INJ_L2_TAG_SINGLE;
  if (pick < 22) return INJ_L2_TAG_DOUBLE;
  if (pick < 28) return INJ_L2_DATA_SINGLE_CLEAN;
  if (pick < 34) return INJ_L2_DATA_SINGLE_DIRTY;
  if (pick < 39) return INJ_L2_DATA_DOUBLE_CLEAN;
  if (pick < 44) return INJ_L2_DATA_DOUBLE_DIRTY;
  if (pick < 47) return INJ_META_TAG_SINGLE;
  if (pick < 49) return INJ_META_TAG_DOUBLE;
  if (pick < 53) return INJ_META_DATA_SINGLE;
  if (pick < 56) return INJ_META_DATA_DOUBLE;
  if (pick < 59) return INJ_WBB_SINGLE;
  if (pick < 61) return INJ_WBB_DOUBLE;
  if (pick < 64) return INJ_AXI_READ_SLVERR;
  if (pick < 67) return INJ_AXI_READ_DECERR;
  if (pick < 70) return INJ_AXI_WRITE_SLVERR;
  if (pick < 73) return INJ_AXI_WRITE_DECERR;
  if (pick < 77) return INJ_RPOISON;
  if (pick < 80) return INJ_TIMEOUT;
  if (pick < 83) return INJ_META_CORRUPT;
  if (pick < 86) return INJ_ATOMIC_SLVERR;
  if (pick < 88) return INJ_ATOMIC_DECERR;
  if (pick < 91) return INJ_ATOMIC_POISON;
  if (pick < 93) return INJ_ATOMIC_TIMEOUT;
  if (pick < 95) return INJ_META_FILL_ERROR;
  if (pick < 97) return INJ_META_FILL_TIMEOUT;
  return INJ_WRITE_TIMEOUT;
endfunction

// A block of the injection surface that this round has not read
function automatic addr_t fresh_block(int slice);
  /*verilator no_inline_task*/
  for (int tries = 0; tries < RAS_PITCH * RAS_HEIGHT; tries++) begin
    int n;
    addr_t block;
    n = surface_next_block;
    surface_next_block = (surface_next_block + 1) % (RAS_PITCH * RAS_HEIGHT);
    block = surface_base(RAS_SURFACE) + (addr_t'(n) << 8);
    if (surface_block_used.exists(n)) continue;
    if ((slice >= 0) && (int'(slice_of(block)) != slice)) continue;
    surface_block_used[n] = 1'b1;
    return block;
  end
  return '1;
endfunction

// A block of the corrupt surface whose metadata line no access has fetched
// since the last reset
function automatic addr_t corrupt_block();
  /*verilator no_inline_task*/
  for (int tries = 0; tries < 64; tries++) begin
    addr_t block;
    addr_t line;
    block = surface_base(CORRUPT_SURFACE) +
        (addr_t'($urandom_range(CORRUPT_PITCH * CORRUPT_HEIGHT - 1)) << 8);
    line = code_line(CORRUPT_SURFACE, block);
    if (corrupt_line_used.exists(line)) continue;
    corrupt_line_used[line] = 1'b1;
    return block;
  end
  return '1;
endfunction

function automatic void taint_block(addr_t block);
  model.taint_line(block);
  model.taint_line(block + 128);
endfunction

// The metadata line that holds a block's code
function automatic addr_t meta_line_of(addr_t block);
  return code_line(RAS_SURFACE, block);
endfunction

// Every block of a surface whose code is held in the given metadata line
function automatic void taint_meta_line(int n, addr_t meta);
  for (int b = 0; b < surface_blocks(n); b++) begin
    addr_t block;
    block = surface_base(n) + (addr_t'(b) << 8);
    if (code_line(n, block) == meta) taint_block(block);
  end
endfunction

// An aligned atomic target of 4 or 8 bytes in the line
function automatic addr_t atomic_target(addr_t line, int size);
  return line + addr_t'((4 << size) * $urandom_range((128 >> (2 + size)) - 1));
endfunction

task automatic probe_system(int c, addr_t addr, output bit err, input int wave = 2);
  int uid;
  uid = core_load(c, wave, (addr >> 6) << 6, MTYPE_SYSTEM, SCOPE_SYSTEM);
  core_wait(c, uid);
  err = core_err(c, uid);
endtask

// Memory may have performed a failed atomic. Its bytes are told to the model
// as a write by another agent.
function automatic void atomic_performed(addr_t addr, int size);
  for (int i = 0; i < (4 << size); i++) host_write(addr + addr_t'(i), mem_read(addr + addr_t'(i)));
endfunction

// A request accepted before its slice was tainted can wait on a write that
// then times out behind the held AW channel, so it may fail as well
function automatic void taint_open_requests(int slice);
  /*verilator no_inline_task*/
  foreach (model.open[uid]) begin
    if (int'(slice_of(model.open[uid].addr)) == slice) model.open[uid].may_err = 1'b1;
  end
endfunction

// One injection from cluster c and its back end into a fresh line, then the
// read that must find it. The expected record is kept for the round's match.
task automatic inject_one(inject_kind_e kind, int c, int thread = 0);
  /*verilator no_inline_task*/
  addr_t line;
  addr_t block;
  addr_t where;
  bit err;
  bit ok;
  bit skip;
  int slice;
  int source;
  int alt_source;
  int unit;
  int lsb;
  int msb;
  bit uncorrected;
  int serial;
  int ram;
  int w;
  w = 3 * thread;
  serial = inject_serial;
  line = inject_line(serial);
  inject_serial++;
  slice = int'(slice_of(line));
  where = line;
  source = -1;
  alt_source = -1;
  ram = -1;
  unit = slice;
  lsb = 7;
  msb = 39;
  uncorrected = 1'b1;
  ok = 1'b0;
  skip = 1'b0;
  if (errors_verbose) begin
    $display("[%0d] injection %0d cluster %0d kind %s line %010h next block %0d", cycle,
             inject_serial - 1, c, kind.name(), line, surface_next_block);
  end
  case (kind)
    INJ_L1_TAG, INJ_L1_DATA: begin
      logic [31:0] value;
      load_wait(c, w, line, MTYPE_AGENT, value, SCOPE_WG);
      wait_cycles(L1_INSTALL_WAIT);
      ok = l1_inject(c, line, kind == INJ_L1_TAG);
      probe_load(c, line, err, SCOPE_WG, w + 2);
      if (err) check_fail($sformatf("L1 parity error at %010h reached the client", line));
      source = (kind == INJ_L1_TAG) ? SOURCE_L1_TAG : SOURCE_L1_DATA;
      unit = 8 + c;
      msb = (kind == INJ_L1_TAG) ? 11 : 39;
      uncorrected = 1'b0;
    end
    INJ_L2_TAG_SINGLE, INJ_L2_TAG_DOUBLE: begin
      bit two;
      bit found;
      two = (kind == INJ_L2_TAG_DOUBLE);
      load_line_clean(c, line);
      if (two) model.taint_set(line);
      ok = l2_tag_inject(line, two);
      probe_chunk(c, line, err);
      if (!two && err) begin
        check_fail($sformatf("L2 tag single-bit error at %010h reached the client", line));
      end
      if (two && ok) begin
        quarantine_take(line, 1'b1, found);
        if (!found) check_fail($sformatf("no quarantine set entry for %010h after its tag double-bit", line));
      end
      source = SOURCE_L2_TAG;
      lsb = 10;
      msb = 18;
      uncorrected = two;
    end
    INJ_L2_DATA_SINGLE_CLEAN, INJ_L2_DATA_SINGLE_DIRTY, INJ_L2_DATA_DOUBLE_CLEAN,
        INJ_L2_DATA_DOUBLE_DIRTY: begin
      bit dirty;
      bit two;
      dirty = (kind == INJ_L2_DATA_SINGLE_DIRTY) || (kind == INJ_L2_DATA_DOUBLE_DIRTY);
      two = (kind == INJ_L2_DATA_DOUBLE_CLEAN) || (kind == INJ_L2_DATA_DOUBLE_DIRTY);
      if (dirty) store_line_dirty(c, line, w + 1);
      else load_line_clean(c, line);
      where = line + addr_t'(8 * $urandom_range(15));

      // The release is acknowledged once the L2 has ordered the stores, which
      // can be before the data array is written, and that write would cover
      // the flip
      if (dirty) wait_cycles(STORE_SETTLE);
      if (dirty && two) model.taint_line(line);
      ok = l2_data_inject(where, two);
      probe_chunk(c, where, err);
      if (dirty && two && !err) begin
        check_fail($sformatf("read of a sector with a dirty double-bit error at %010h succeeded",
                             where));
      end
      if (!(dirty && two) && err) begin
        check_fail($sformatf("L2 data error (kind %0d) at %010h reached the client", kind, where));
      end
      source = SOURCE_L2_DATA;
      uncorrected = dirty && two;
    end
    INJ_META_TAG_SINGLE, INJ_META_DATA_SINGLE, INJ_META_DATA_DOUBLE, INJ_META_TAG_DOUBLE: begin
      addr_t other;
      addr_t meta;
      bit two;
      bit data;
      two = (kind == INJ_META_DATA_DOUBLE) || (kind == INJ_META_TAG_DOUBLE);
      data = (kind == INJ_META_DATA_SINGLE) || (kind == INJ_META_DATA_DOUBLE);

      // The blocks of a slice share one metadata line, so these kinds take
      // turns
      lock_take(LOCK_META);
      block = fresh_block(-1);
      other = '1;
      if (block != '1) other = fresh_block(int'(slice_of(block)));
      skip = (other == '1);
      if (!skip) begin
        meta = meta_line_of(block);
        if (meta_line_of(other) != meta) begin
          check_fail($sformatf("blocks %010h and %010h of one slice have different metadata lines",
                               block, other));
        end
        if (two) begin
          for (int n = 0; n < RAS_PITCH * RAS_HEIGHT; n++) begin
            addr_t b;
            b = surface_base(RAS_SURFACE) + (addr_t'(n) << 8);
            if (slice_of(b) == slice_of(block)) taint_block(b);
          end
        end

        // The block is one depth value, so the flush stores it compressed
        // under a new code. The flush's metadata walk writes the line back
        // as well, so the flip lands in a clean line and the refetch after it
        // reads the new code from memory.
        if (kind == INJ_META_TAG_DOUBLE) begin
          int uid;
          bit done;
          bit failed;
          block_t flat;
          logic [31:0] depth;
          depth = 32'h3F00_0000 | ($urandom & 32'h0000_FFFF);
          for (int i = 0; i < 64; i++) flat[32*i+:32] = depth;
          uid = zb_write(c, 3, block, flat, '1);
          zb_wait(c, uid);
          maint_range(1, block, block + 256, done, failed);
        end else begin
          load_line_clean(c, block);
        end
        ok = meta_inject(meta, $urandom_range(7), data, two);
        probe_chunk(c, other, err);

        // An earlier double-bit of the round may have left POISON codes in
        // the line, and the model marks the blocks of such codes
        if (!two && err && !model.may_fail(other)) begin
          check_fail($sformatf("metadata single-bit error at %010h reached the client", meta));
        end
        if (kind == INJ_META_TAG_DOUBLE) probe_chunk(c, block, err);
        source = data ? SOURCE_META_DATA : SOURCE_META_TAG;
        unit = int'(slice_of(block));
        where = meta;
        lsb = 6;
        uncorrected = two;

        // The record of a lost tag carries the line of the access that found
        // it. A flush from another lane can reach the entry first with its
        // metadata walk, whose address holds only the set, so A[13:8] is
        // matched.
        if (kind == INJ_META_TAG_DOUBLE) begin
          lsb = 8;
          msb = 13;
        end
      end
      lock_give(LOCK_META);
    end
    INJ_WBB_SINGLE, INJ_WBB_DOUBLE: begin
      addr_t pair[2];
      int rows[2];
      int target;
      longint begun;
      bit held_long;
      logic [31:0] data;

      // Both lines of a block, so one flush writes both and one of them is
      // still unread while the other waits in the held AW register
      pair[0] = {line[39:8], 8'd0};
      pair[1] = pair[0] + 128;
      for (int k = 0; k < 2; k++) begin
        for (int half = 0; half < 2; half++) begin
          void'(core_store(c, w + 1, pair[k] + addr_t'(64 * half), '1,
                           wbb_half_data(pair[k], half, serial), MTYPE_AGENT));
        end
      end
      fence_wait(c, w + 1, SCOPE_AGENT, 2);
      lock_take(LOCK_MAINT);
      lock_take(LOCK_PORT + slice);
      for (int r = 0; r < WBB_ROWS; r++) wbb_snapshot[r] = wbb_peek(slice, r);
      mem_hold(slice, "aw", 1'b1);
      apb_write(REG_MAINT_START_LO, {pair[0][31:7], 7'd0});
      apb_write(REG_MAINT_START_HI, {24'd0, pair[0][39:32]});
      apb_write(REG_MAINT_END_LO, {pair[0][31:7] + 25'd2, 7'd0});
      apb_write(REG_MAINT_END_HI, {24'd0, pair[0][39:32]});
      apb_write(REG_MAINT_CMD, 32'h8000_0001);
      begun = cycle;
      rows = '{-1, -1};
      held_long = 1'b0;
      while (((rows[0] < 0) || (rows[1] < 0)) && (cycle - begun < WBB_FIND_BUDGET)) begin
        wait_cycles(20);
        for (int k = 0; k < 2; k++) rows[k] = wbb_find_row(slice, pair[k], serial);

        // Traffic write-backs of the slice wait behind the held AW channel
        // and can time out, which quarantines their lines. The slice is
        // tainted until the round's reset once the hold has lasted half the
        // shortest timeout, leaving the other half for the time a write may
        // have waited before the hold.
        if (!held_long && (timeout_units > 0) &&
            (cycle - begun >= longint'((timeout_units - 1) * 32))) begin
          held_long = 1'b1;
          model.taint_slice(pair[0]);
          taint_open_requests(slice);
          wbb_long_holds++;
          $display("[%0d] AW of slice %0d held %0d cycles for injection %0d, slice tainted", cycle,
                   slice, cycle - begun, serial);
        end
      end

      // A line whose write sits in the AW register has had its rows read
      target = -1;
      for (int k = 1; k >= 0; k--) begin
        if ((rows[k] >= 0) && !(m_axi_awvalid[slice] &&
                                (m_axi_awaddr[40*slice+7+:33] == pair[k][39:7]))) begin
          target = k;
        end
      end
      ok = (target >= 0);
      if (ok) begin
        int w;
        int first;
        line = pair[target];
        w = $urandom_range(7);
        first = $urandom_range(63);
        wbb_flip(slice, rows[target], 64 * w + first);
        if (kind == INJ_WBB_DOUBLE) begin
          wbb_flip(slice, rows[target], 64 * w + ((first + 1 + $urandom_range(62)) % 64));
          model.taint_line(line);
        end
      end
      mem_hold(slice, "aw", 1'b0);
      if (errors_verbose) begin
        $display("[%0d] AW of slice %0d released after %0d cycles for injection %0d", cycle, slice,
                 cycle - begun, serial);
      end
      lock_give(LOCK_PORT + slice);
      data = '0;
      while (!data[1] && (cycle - begun < MAINT_BUDGET)) begin
        apb_read(REG_MAINT_STATUS, data);
        last_progress = cycle;
      end
      if (!data[1]) check_fail($sformatf("flush of %010h not done", pair[0]));
      apb_write(REG_MAINT_STATUS, 32'h6);
      apb_write(REG_IRQ_STATUS, 32'h8);
      lock_give(LOCK_MAINT);
      probe_chunk(c, line, err);
      if ((kind == INJ_WBB_SINGLE) && err) check_fail($sformatf("WBB single-bit at %010h failed a read", line));
      source = SOURCE_WBB;
      where = line;
      uncorrected = (kind == INJ_WBB_DOUBLE);
    end
    INJ_AXI_READ_SLVERR, INJ_AXI_READ_DECERR, INJ_RPOISON, INJ_TIMEOUT: begin
      model.taint_line(line);
      case (kind)
        INJ_AXI_READ_SLVERR: mem_error(line, 1'b0, RETRIES + 1, 2'b10);
        INJ_AXI_READ_DECERR: mem_error(line, 1'b0, RETRIES + 1, 2'b11);
        INJ_RPOISON: mem_poison(line + addr_t'(8 * $urandom_range(15)));
        default: mem_stall(line, 1'b0, RETRIES + 1, timeout_cycles(3));
      endcase
      if (kind == INJ_RPOISON) begin
        int uid;
        uid = zb_read(c, 2, line);
        zb_wait(c, uid);
        err = zb_error(c, uid);
      end else begin
        probe_load(c, line, err, SCOPE_AGENT, w + 2);
      end
      if (!err) check_fail($sformatf("read fault (kind %0d) at %010h returned no error", kind, line));
      ok = 1'b1;
      source = (kind == INJ_AXI_READ_SLVERR || kind == INJ_AXI_READ_DECERR) ? SOURCE_AXI_READ :
          ((kind == INJ_RPOISON) ? SOURCE_POISON : SOURCE_TIMEOUT);
    end
    INJ_AXI_WRITE_SLVERR, INJ_AXI_WRITE_DECERR, INJ_WRITE_TIMEOUT: begin
      bit done;
      bit failed;
      bit found;
      int write_failure;
      store_line_dirty(c, line, w + 1);
      model.taint_line(line);
      write_failure = model.write_failure_armed(stamp());
      if (kind == INJ_WRITE_TIMEOUT) mem_stall(line, 1'b1, RETRIES + 1, timeout_cycles(3));
      else mem_error(line, 1'b1, RETRIES + 1, (kind == INJ_AXI_WRITE_SLVERR) ? 2'b10 : 2'b11);
      maint_range(1, line, line + 128, done, failed);
      if (done) model.write_failure_over(write_failure, stamp());
      if (done && !failed) begin
        check_fail($sformatf("flush of %010h with a failing write (kind %0d) reported no failure",
                             line, kind));
      end
      probe_chunk(c, line, err);
      if (!err) begin
        check_fail($sformatf("read of %010h after its write failed (kind %0d) returned no error",
                             line, kind));
      end
      quarantine_take(line, 1'b0, found);
      if (!found) begin
        check_fail($sformatf("no quarantine entry for %010h after its write failed (kind %0d)",
                             line, kind));
      end
      ok = 1'b1;
      source = (kind == INJ_WRITE_TIMEOUT) ? SOURCE_TIMEOUT : SOURCE_AXI_WRITE;
    end
    INJ_ATOMIC_SLVERR, INJ_ATOMIC_DECERR, INJ_ATOMIC_POISON, INJ_ATOMIC_TIMEOUT: begin
      addr_t x;
      int size;
      int op;
      int uid;
      bit found;

      // A system-scope atomic on a system-coherent page is performed by memory
      size = $urandom_range(1);
      x = atomic_target(line, size);
      op = (kind == INJ_ATOMIC_POISON) ? AMO_SWAP : $urandom_range(AMO_CAS);
      model.taint_line(x);
      lock_take(LOCK_PORT + int'(port_of(x)));
      case (kind)
        INJ_ATOMIC_SLVERR: mem_error(x, 1'b1, 1, 2'b10);
        INJ_ATOMIC_DECERR: mem_error(x, 1'b1, 1, 2'b11);
        INJ_ATOMIC_POISON: mem_poison(x);
        default: mem_stall(x, 1'b1, 1, timeout_cycles(2));
      endcase
      uid = core_atomic(c, w, x, op, size, {$urandom, $urandom}, {$urandom, $urandom},
                        MTYPE_SYSTEM, SCOPE_SYSTEM, 0);
      core_wait(c, uid);
      lock_give(LOCK_PORT + int'(port_of(x)));
      if (!core_err(c, uid)) begin
        check_fail($sformatf("atomic (kind %0d) at %010h returned no error", kind, x));
      end
      case (kind)
        INJ_ATOMIC_SLVERR, INJ_ATOMIC_DECERR: begin
          probe_system(c, x, err, w + 2);
          if (err) check_fail($sformatf("read of %010h after its failed atomic returned an error", x));
          source = SOURCE_AXI_WRITE;
          alt_source = SOURCE_AXI_READ;
        end
        INJ_ATOMIC_POISON: begin
          atomic_performed(x, size);
          source = SOURCE_POISON;
          lsb = 6;
        end
        default: begin
          wait_cycles(timeout_cycles(2));
          atomic_performed(x, size);
          probe_system(c, x, err, w + 2);
          if (!err) check_fail($sformatf("read of %010h after its atomic timed out returned no error", x));
          quarantine_take(line, 1'b0, found);
          if (!found) check_fail($sformatf("no quarantine entry for %010h after its atomic timed out", x));
          probe_system(c, x, err, w + 2);
          if (err) check_fail($sformatf("read of %010h failed after its quarantine entry was cleared", x));
          source = SOURCE_TIMEOUT;
        end
      endcase
      where = x;
      ok = 1'b1;
    end
    INJ_TRANSIT_SINGLE, INJ_TRANSIT_DATA_DOUBLE: begin
      bit write;
      bit two;
      int uid;
      write = $urandom_range(1);
      two = (kind == INJ_TRANSIT_DATA_DOUBLE);
      if (two) model.taint_line(line);

      // A poisoned store completes, and a later read of its bytes fails
      if (write) begin
        chunk_t data;
        for (int i = 0; i < 64; i++) data[8*i+:8] = 8'($urandom);
        void'(core_store(c, w + 1, line, '1, data, MTYPE_AGENT));
        transit_inject(c, line, 1'b1, !two && $urandom_range(1), two, ram, unit);
        fence_wait(c, w + 1, SCOPE_AGENT, 2);
        probe_load(c, line, err, SCOPE_AGENT, w + 2);
      end else begin
        uid = core_load(c, w + 2, line, MTYPE_AGENT, SCOPE_AGENT);
        transit_inject(c, line, 1'b0, !two && $urandom_range(1), two, ram, unit);
        core_wait(c, uid);
        err = core_err(c, uid);
      end
      if (two && !err) begin
        check_fail($sformatf("transit RAM %02h double-bit in the data of %010h returned no error",
                             ram, line));
      end
      if (!two && err) begin
        check_fail($sformatf("transit RAM %02h single-bit on %010h reached the client", ram, line));
      end
      ok = (ram >= 0);
      source = SOURCE_TRANSIT;
      uncorrected = two;
    end
    INJ_META_FILL_ERROR, INJ_META_FILL_TIMEOUT: begin
      addr_t meta;
      int uid;
      block = corrupt_block();
      skip = (block == '1);
      if (!skip) begin
        meta = code_line(CORRUPT_SURFACE, block);
        taint_meta_line(CORRUPT_SURFACE, meta);
        if (kind == INJ_META_FILL_ERROR) begin
          mem_error(meta, 1'b0, RETRIES + 1, $urandom_range(1) ? 2'b10 : 2'b11);
        end else begin
          mem_stall(meta, 1'b0, RETRIES + 1, timeout_cycles(3));
        end
        uid = zb_read(c, 3, block);
        zb_wait(c, uid);
        err = zb_error(c, uid);
        if (!err) begin
          check_fail($sformatf("read of %010h whose metadata fill failed (kind %0d) returned no error",
                               block, kind));
        end
        source = (kind == INJ_META_FILL_ERROR) ? SOURCE_AXI_READ : SOURCE_TIMEOUT;
        unit = int'(slice_of(block));
        where = meta;
        lsb = 6;
        ok = 1'b1;
      end
    end
    default: begin
      int high;
      int uid;
      addr_t code;
      logic [7:0] value;
      block = corrupt_block();
      skip = (block == '1);
      if (!skip) begin
        taint_block(block);
        code = code_byte(CORRUPT_SURFACE, block, high);
        value = mem_read(code);
        if (high) value[7:4] = 4'h8 + 4'($urandom_range(6));
        else value[3:0] = 4'h8 + 4'($urandom_range(6));
        memory_poke(code, value);
        uid = zb_read(c, 3, block);
        zb_wait(c, uid);
        err = zb_error(c, uid);
        if (!err) check_fail($sformatf("read of %010h with a reserved code returned no error", block));
        source = SOURCE_DECOMP;
        unit = int'(slice_of(block));
        where = block;
        lsb = 8;
        ok = 1'b1;
      end
    end
  endcase
  if (skip) begin
    inject_skipped++;
  end else if (!ok) begin
    inject_lost++;
    check_fail($sformatf("injection kind %0d at %010h: no array entry holds the line", kind, line));
  end else begin
    expect_record(kind, source, unit, where, lsb, msb, 1'b1, uncorrected, alt_source, ram);
  end
endtask

// =============================================================================
// Directed error cases
// =============================================================================

task automatic program_ras_surface();
  /*verilator no_inline_task*/
  describe_surface(RAS_SURFACE, `THB_ZFMT_D32F, 1'b1, RAS_PITCH, RAS_HEIGHT, -1);
  program_surface(RAS_SURFACE);
  describe_surface(CORRUPT_SURFACE, `THB_ZFMT_D32F, 1'b1, CORRUPT_PITCH, CORRUPT_HEIGHT, -1);
  program_surface(CORRUPT_SURFACE);
  surface_block_used.delete();
  corrupt_line_used.delete();
  surface_next_block = 0;
endtask

function automatic block_t random_full_block();
  /*verilator no_inline_task*/
  block_t data;
  for (int i = 0; i < 64; i++) data[32*i+:32] = $urandom;
  return data;
endfunction

// Double-bit error in one line of a managed block, dirty or clean
task automatic case_block_double(bit dirty, int half);
  /*verilator no_inline_task*/
  addr_t block;
  addr_t word;
  addr_t other;
  int uid;
  bit err;
  bit done;
  bit failed;
  phase = $sformatf("case %s block double-bit, line %0d", dirty ? "dirty" : "clean", half);
  block = fresh_block(-1);
  if (!dirty) clean_block_case[block] = 1'b1;
  if (dirty) uid = zb_write(INJECTOR, 3, block, random_full_block(), '1);
  else uid = zb_read(INJECTOR, 3, block);
  zb_wait(INJECTOR, uid);
  word = block + addr_t'(128 * half + 8 * $urandom_range(15));
  other = block + addr_t'(128 * (1 - half));

  // A clean line is refetched, so only the dirty block may fail its reads
  if (dirty) begin
    taint_block(block);
    wait_cycles(STORE_SETTLE);
  end
  if (!l2_data_inject(word, 1'b1)) begin
    check_fail($sformatf("block %010h not found in the L2 tags", block));
    return;
  end
  probe_chunk(INJECTOR, word, err);
  if (dirty && !err) check_fail($sformatf("read of the poisoned sector at %010h succeeded", word));
  if (!dirty && err) begin
    check_failed("errors.clean_block.read",
                 $sformatf("read of %010h with a double-bit word in a clean managed block failed",
                           word));
  end
  probe_chunk(INJECTOR, other, err);
  if (err) check_fail($sformatf("read of the other line %010h of the block failed", other));
  if (dirty) begin
    maint_range(1, block, block + 256, done, failed);
    if (done) begin
      if (code_in_memory(RAS_SURFACE, block) != `THB_ZCODE_RAW) begin
        check_fail($sformatf("block %010h with a poisoned sector stored with code %0h", block,
                             code_in_memory(RAS_SURFACE, block)));
      end
      if (!mem_poisoned(word)) check_fail($sformatf("write-back of %010h carried no poison", word));
    end
    probe_chunk(INJECTOR, word, err);
    if (!err) begin
      check_fail($sformatf("read of the poisoned sector at %010h after the flush succeeded", word));
    end
  end
  expect_record(dirty ? INJ_L2_DATA_DOUBLE_DIRTY : INJ_L2_DATA_DOUBLE_CLEAN, SOURCE_L2_DATA,
                int'(slice_of(block)), word, 7, 39, 1'b1, dirty);
endtask

// A write of one half of a managed block fails, so the whole block is quarantined
task automatic case_block_half_fails();
  /*verilator no_inline_task*/
  addr_t block;
  int uid;
  bit err;
  bit done;
  bit failed;
  int index;
  bit whole;
  logic [31:0] low;
  int write_failure;
  phase = "case block half fails";
  block = fresh_block(-1);
  describe_surface(RAS_SURFACE, `THB_ZFMT_D32F, 1'b0, RAS_PITCH, RAS_HEIGHT, -1);
  apb_write(REG_SURFACE, 32'h21);
  uid = zb_write(INJECTOR, 3, block, random_full_block(), '1);
  zb_wait(INJECTOR, uid);
  taint_block(block);
  write_failure = model.write_failure_armed(stamp());
  mem_error(block, 1'b1, RETRIES + 1, 2'b10);
  maint_range(1, block, block + 256, done, failed);
  if (done) model.write_failure_over(write_failure, stamp());
  if (done && !failed) check_fail("flush of a block whose half fails reported no failure");
  probe_chunk(INJECTOR, block, err);
  if (!err) check_fail($sformatf("read of the failed half %010h returned no error", block));
  probe_chunk(INJECTOR, block + 128, err);
  if (!err) check_fail($sformatf("read of the written half %010h returned no error", block + 128));
  quarantine_find(block, 1'b0, index, whole);
  if (index < 0) begin
    check_fail($sformatf("no quarantine entry for block %010h", block));
  end else begin
    apb_read(REG_QUAR_BASE + 16'(int'(slice_of(block)) * 256 + 16'h80 + 8 * index), low);
    if (!low[1]) check_fail($sformatf("quarantine entry of block %010h lacks the block bit", block));
  end
  quarantine_clear_all();
  apb_write(REG_SURFACE, 32'h23);
  expect_record(INJ_AXI_WRITE_SLVERR, SOURCE_AXI_WRITE, int'(slice_of(block)), block, 8, 39, 1'b1,
                1'b1);
endtask

// A write-back times out after issue, then a younger store to its line
task automatic case_timeout_then_store();
  /*verilator no_inline_task*/
  addr_t line;
  bit done;
  bit failed;
  bit err;
  logic [31:0] data;
  longint begun;
  int younger;
  int write_failure;
  phase = "case write timeout then store";
  line = inject_line(inject_serial);
  inject_serial++;
  store_line_dirty(INJECTOR, line);
  model.taint_line(line);
  write_failure = model.write_failure_armed(stamp());
  mem_stall(line, 1'b1, RETRIES + 1, timeout_cycles(3));
  apb_write(REG_MAINT_START_LO, {line[31:7], 7'd0});
  apb_write(REG_MAINT_START_HI, {24'd0, line[39:32]});
  apb_write(REG_MAINT_END_LO, {line[31:7] + 25'd1, 7'd0});
  apb_write(REG_MAINT_END_HI, {24'd0, line[39:32]});
  apb_write(REG_MAINT_CMD, 32'h8000_0001);
  wait_cycles(200);
  younger = core_store_word(INJECTOR - 1, 3, line + 8, 64'h0123_4567_89AB_CDEF, 8, MTYPE_AGENT,
                            SCOPE_AGENT, 2);
  begun = cycle;
  data = '0;
  while (!data[1] && (cycle - begun < MAINT_BUDGET)) begin
    apb_read(REG_MAINT_STATUS, data);
    last_progress = cycle;
  end
  if (!data[1]) check_fail("flush with a timed-out write not done");
  apb_write(REG_MAINT_STATUS, 32'h6);
  apb_write(REG_IRQ_STATUS, 32'h8);

  // Random traffic keeps the other clusters busy, so only the store is awaited
  core_wait(INJECTOR - 1, younger);
  wait_cycles(timeout_cycles(3));
  model.write_failure_over(write_failure, stamp());
  probe_chunk(INJECTOR, line, err);
  quarantine_clear_all();
  expect_record(INJ_TIMEOUT, SOURCE_TIMEOUT, int'(slice_of(line)), line, 7, 39, 1'b1, 1'b1);
endtask

// The maintenance engine takes a range command without waiting for it
task automatic maint_start(int op, addr_t start, addr_t stop);
  /*verilator no_inline_task*/
  apb_write(REG_MAINT_START_LO, {start[31:7], 7'd0});
  apb_write(REG_MAINT_START_HI, {24'd0, start[39:32]});
  apb_write(REG_MAINT_END_LO, {stop[31:7], 7'd0});
  apb_write(REG_MAINT_END_HI, {24'd0, stop[39:32]});
  apb_write(REG_MAINT_CMD, 32'h8000_0000 | 32'(op));
endtask

// MAINT_STATUS once the command is done or the cycle is reached
task automatic maint_poll(longint deadline, output logic [31:0] data);
  /*verilator no_inline_task*/
  data = '0;
  while (!data[1] && (cycle < deadline)) begin
    apb_read(REG_MAINT_STATUS, data);
    last_progress = cycle;
  end
endtask

// Free write-back buffer entries of a slice, read at the memory interface
// because no register holds them
function automatic int wbb_room(int slice, bit meta);
  /*verilator no_inline_task*/
  case (slice)
    0: return meta ? int'(u_dut.g_slice[0].u_slice.u_mif.m_wbb_room_meta) :
                     int'(u_dut.g_slice[0].u_slice.u_mif.m_wbb_room_data);
    1: return meta ? int'(u_dut.g_slice[1].u_slice.u_mif.m_wbb_room_meta) :
                     int'(u_dut.g_slice[1].u_slice.u_mif.m_wbb_room_data);
    2: return meta ? int'(u_dut.g_slice[2].u_slice.u_mif.m_wbb_room_meta) :
                     int'(u_dut.g_slice[2].u_slice.u_mif.m_wbb_room_data);
    default: return meta ? int'(u_dut.g_slice[3].u_slice.u_mif.m_wbb_room_meta) :
                           int'(u_dut.g_slice[3].u_slice.u_mif.m_wbb_room_data);
  endcase
endfunction

// Once the block is idle, every write-back buffer entry must be free within
// four memory timeouts, the longest a held write response is kept
task automatic wbb_room_check(string when);
  /*verilator no_inline_task*/
  longint begun;
  bit full;
  begun = cycle;
  full = 1'b0;
  while (!full && (cycle - begun < timeout_cycles(4))) begin
    full = 1'b1;
    for (int s = 0; s < 4; s++) begin
      if ((wbb_room(s, 1'b0) != WBB_DATA_ENTRIES) || (wbb_room(s, 1'b1) != WBB_META_ENTRIES)) begin
        full = 1'b0;
      end
    end
    if (!full) wait_cycles(16);
  end
  for (int s = 0; s < 4; s++) begin
    if ((wbb_room(s, 1'b0) != WBB_DATA_ENTRIES) || (wbb_room(s, 1'b1) != WBB_META_ENTRIES)) begin
      check_fail($sformatf(
                 "slice %0d has %0d of %0d data and %0d of %0d metadata WBB entries free %s", s,
                 wbb_room(s, 1'b0), WBB_DATA_ENTRIES, wbb_room(s, 1'b1), WBB_META_ENTRIES, when));
    end
  end
endtask

// A case that leaves a request open past its bound is failed, and a reset
// then drops it, so that the run goes on. The records logged so far are
// matched first, because the reset clears the queue and the counters.
task automatic recover_by_reset();
  /*verilator no_inline_task*/
  collect_model_errors();
  match_records();
  reset_block(1 + $urandom_range(20), 1'b1, 1'b1);
  memory_clear_injections();
  foreach (lock_held[i]) lock_held[i] = 1'b0;
  error_round_setup();
endtask

// A write-back whose response is held past the memory timeout and then
// answered with SLVERR, then a system release, a second flush and a miss on
// its line. The entry retires at the timeout, so the release and both flushes
// end before the late response, the first flush with its failed-write bit,
// and the miss fails on the quarantine entry of the line. The free WBB
// entries are counted at the end of the round.
task automatic case_timeout_release_flush_miss();
  /*verilator no_inline_task*/
  addr_t line;
  longint begun;
  logic [31:0] data;
  int release_uid;
  int miss_uid;
  bit found;
  bit stuck;
  int write_failure;
  phase = "case write-back timeout, release, flush and miss";
  line = inject_line(inject_serial);
  inject_serial++;
  store_line_dirty(INJECTOR, line);
  model.taint_line(line);
  write_failure = model.write_failure_armed(stamp());
  mem_stall(line, 1'b1, 1, timeout_cycles(3));
  mem_error(line, 1'b1, 1, 2'b10);
  lock_take(LOCK_MAINT);
  maint_start(1, line, line + 128);
  begun = cycle;
  wait_cycles(200);
  release_uid = core_fence(INJECTOR - 1, 1, SCOPE_SYSTEM, 2);

  // Both end at the retirement, well before the late response
  maint_poll(begun + timeout_cycles(2), data);
  if (!data[1]) begin
    check_fail($sformatf("flush of %010h not done %0d cycles after its write-back was held", line,
                         timeout_cycles(2)));
  end else if (!data[2]) begin
    check_fail($sformatf("flush of %010h whose write-back timed out reported no failure", line));
  end
  while (!core_done(INJECTOR - 1, release_uid) && (cycle - begun < timeout_cycles(2))) begin
    wait_cycles(1);
  end
  if (!core_done(INJECTOR - 1, release_uid)) begin
    check_fail($sformatf(
               "system release not done %0d cycles after the write-back of %010h was held",
               timeout_cycles(2), line));
  end

  // The rest of the case waits up to the recovery bound
  maint_poll(begun + RECOVER_BUDGET, data);
  stuck = !data[1];
  apb_write(REG_MAINT_STATUS, 32'h6);
  apb_write(REG_IRQ_STATUS, 32'h8);
  while (!stuck && !core_done(INJECTOR - 1, release_uid)) begin
    wait_cycles(1);
    stuck = (cycle - begun >= RECOVER_BUDGET);
  end
  if (!stuck) begin
    begun = cycle;
    maint_start(1, line, line + 128);
    maint_poll(begun + timeout_cycles(2), data);
    stuck = !data[1];
    if (stuck) begin
      check_fail($sformatf("second flush of %010h not done in %0d cycles", line,
                           timeout_cycles(2)));
    end
    apb_write(REG_MAINT_STATUS, 32'h6);
    apb_write(REG_IRQ_STATUS, 32'h8);
  end
  lock_give(LOCK_MAINT);
  if (!stuck) begin
    begun = cycle;
    miss_uid = zb_read(INJECTOR, 1, line);
    while (!zb_done(INJECTOR, miss_uid) && (cycle - begun < timeout_cycles(2))) wait_cycles(1);
    stuck = !zb_done(INJECTOR, miss_uid);
    if (stuck) begin
      check_fail($sformatf("miss on %010h after its write-back timed out not done in %0d cycles",
                           line, timeout_cycles(2)));
    end else if (!zb_error(INJECTOR, miss_uid)) begin
      check_fail($sformatf("miss on %010h after its write-back timed out returned no error", line));
    end
  end
  if (stuck) begin
    check_fail($sformatf("the write-back timeout case on %010h left a request open; reset", line));
    recover_by_reset();
    return;
  end
  model.write_failure_over(write_failure, stamp());
  quarantine_take(line, 1'b0, found);
  if (!found) begin
    check_fail($sformatf("no quarantine entry for %010h after its write-back timed out", line));
  end
  expect_record(INJ_WRITE_TIMEOUT, SOURCE_TIMEOUT, int'(slice_of(line)), line, 7, 39, 1'b1, 1'b1);
endtask

// A write-back answered with SLVERR on every attempt, its first response held
// for half a timeout, and one system release from another cluster 200 cycles
// after the flush starts: a release fence, then a store-release, then an
// atomic with release, each over a write-back of its own. The memory
// interface takes one barrier at a time, so the cluster traffic pauses and no
// other barrier can take the failed write first. Each release must complete
// with an error, and the store and the atomic must change nothing, which the
// model checks on the loads that follow. A system release after the last
// flush completes without an error.
task automatic case_release_after_failed_write();
  /*verilator no_inline_task*/
  addr_t line;
  addr_t target;
  longint begun;
  logic [31:0] data;
  int c;
  int uid;
  int load_uid;
  int write_failure;
  bit found;
  bit stuck;
  string what;
  phase = "case release after failed write";
  drain_records();
  traffic_pause = 1'b1;
  begun = cycle;
  for (int k = 0; k < CLUSTERS; k++) begin
    while (!core_idle(k) && (cycle - begun < RECOVER_BUDGET)) wait_cycles(1);
  end
  stuck = 1'b0;
  for (int kind = 0; (kind < 3) && !stuck; kind++) begin
    c = INJECTOR - 1 - kind;
    line = inject_line(inject_serial);
    target = inject_line(inject_serial + 1);
    inject_serial += 2;
    store_line_dirty(INJECTOR, line);
    model.taint_line(line);
    write_failure = model.write_failure_armed(stamp());
    mem_stall(line, 1'b1, 1, timeout_cycles(1) / 2);
    mem_error(line, 1'b1, RETRIES + 1, 2'b10);
    lock_take(LOCK_MAINT);
    maint_start(1, line, line + 128);
    begun = cycle;
    wait_cycles(200);
    case (kind)
      0: begin
        what = "release fence";
        uid  = core_fence(c, 1, SCOPE_SYSTEM, 2);
      end
      1: begin
        what = "store-release";
        uid  = core_store_word(c, 1, target + 16, 64'h5A5A_0F0F_A5A5_F0F0, 8, MTYPE_AGENT,
                               SCOPE_SYSTEM, 2);
      end
      default: begin
        what = "atomic with release";
        target = atomic_target(target, 0);
        uid = core_atomic(c, 1, target, AMO_ADD, 0, 64'd1, 64'd0, MTYPE_AGENT, SCOPE_SYSTEM, 2);
      end
    endcase

    // The flush and the release end at the entry's retirement
    maint_poll(begun + RECOVER_BUDGET, data);
    stuck = !data[1];
    if (stuck) begin
      check_fail($sformatf("flush of %010h whose write-back failed not done", line));
    end else if (!data[2]) begin
      check_fail($sformatf("flush of %010h whose write-back failed reported no failure", line));
    end
    apb_write(REG_MAINT_STATUS, 32'h6);
    apb_write(REG_IRQ_STATUS, 32'h8);
    lock_give(LOCK_MAINT);
    while (!core_done(c, uid) && (cycle - begun < RECOVER_BUDGET)) wait_cycles(1);
    if (!core_done(c, uid)) begin
      check_fail($sformatf("system %s not done %0d cycles after the write-back of %010h was held",
                           what, RECOVER_BUDGET, line));
      stuck = 1'b1;
    end else if (!core_err(c, uid)) begin
      check_fail($sformatf("system %s during the failed write-back of %010h completed without an error",
                           what, line));
    end
    if (stuck) break;
    model.write_failure_over(write_failure, stamp());

    // The store or the atomic was not performed
    if (kind != 0) begin
      load_uid = core_load(c, 1, (target >> 6) << 6, MTYPE_AGENT);
      core_wait(c, load_uid);
    end
    quarantine_take(line, 1'b0, found);
    if (!found) begin
      check_fail($sformatf("no quarantine entry for %010h after its write-back failed", line));
    end
    expect_record(INJ_AXI_WRITE_SLVERR, SOURCE_AXI_WRITE, int'(slice_of(line)), line, 7, 39, 1'b1,
                  1'b1);

    // Each write-back logs four records, which the queue must not drop
    drain_records();
  end
  if (stuck) begin
    traffic_pause = 1'b0;
    check_fail("the failed write-back release case left a request open; reset");
    recover_by_reset();
    return;
  end

  // Nothing fails once the write-backs have retired
  uid = core_fence(INJECTOR - 1, 1, SCOPE_SYSTEM, 2);
  core_wait(INJECTOR - 1, uid);
  if (core_err(INJECTOR - 1, uid)) begin
    check_fail("system release after the failed write-backs had retired completed with an error");
  end
  traffic_pause = 1'b0;
endtask

// A double-bit tag error on a pending way, then in a set word. Each set holds
// a line whose fill is held at memory, with a second read waiting on it, when
// a read of the other line of its block reads the set. The memory timeout is
// off while the fill is held, so the line stays pending however long the miss
// waits for a tracker. After the quarantine is cleared every line of the case
// must read back without an error.
task automatic case_tag_double_pending();
  /*verilator no_inline_task*/
  for (int step = 0; step < 2; step++) begin
    addr_t line;
    addr_t other;
    int set;
    int way;
    int uid[3];
    bit err;
    int index;
    bit whole;
    longint begun;
    logic [L2_TAG_CODED_W-1:0] entry;
    phase = step ? "case set word double-bit" : "case tag double-bit on a pending way";
    line = inject_line(inject_serial);
    inject_serial++;
    other = line ^ addr_t'(128);
    set = int'(line[18:10]);
    model.taint_set(line);
    apb_write(REG_MEM_TIMEOUT, 32'h0);
    mem_hold_read(line, 1'b1);
    uid[0] = zb_read(INJECTOR, 1, line);
    wait_cycles(60);
    uid[1] = zb_read(INJECTOR, 1, line + 64);

    // Random traffic can hold the miss behind busy trackers, so the line is
    // polled until a tracker owns it
    way = -1;
    entry = '0;
    begun = cycle;
    while (((way < 0) || !entry[37]) && (cycle - begun < PENDING_FIND_BUDGET)) begin
      wait_cycles(10);
      way = l2_find_way(line);
      if (way >= 0) entry = l2_tag_peek(int'(slice_of(line)), l2_bank_of(set[8:0]), way, set / 4);
    end
    if ((way < 0) || !entry[37]) begin
      for (int w = 0; w < 16; w++) begin
        $display("set %0d way %0d entry %h", set, w,
                 l2_tag_peek(int'(slice_of(line)), l2_bank_of(set[8:0]), w, set / 4));
      end
      check_fail($sformatf("line %010h is not pending %0d cycles after its read (way %0d)", line,
                           cycle - begun + 60, way));
    end else if (step == 0) begin
      void'(l2_tag_inject(line, 1'b1));
    end else begin
      logic [71:0] mask;
      mask = flip_mask(L2_SET_WORD_CODED_W, 1'b1);
      for (int b = 0; b < L2_SET_WORD_CODED_W; b++) begin
        if (mask[b]) l2_set_word_flip(int'(slice_of(line)), set, b);
      end
    end

    // The read of the other line must fail on the quarantined set without
    // waiting for the held fill
    uid[2] = zb_read(INJECTOR, 1, other);
    begun = cycle;
    while (!zb_done(INJECTOR, uid[2]) && (cycle - begun < PENDING_FIND_BUDGET)) wait_cycles(1);
    if (!zb_done(INJECTOR, uid[2])) begin
      check_fail($sformatf("read of %010h in a set with a double-bit error waited for a held fill",
                           other));
    end
    mem_hold_read(line, 1'b0);
    apb_write(REG_MEM_TIMEOUT, 32'(timeout_units));
    for (int i = 0; i < 3; i++) zb_wait(INJECTOR, uid[i]);
    quarantine_find(line, 1'b1, index, whole);
    if (index < 0) check_fail($sformatf("no quarantine set entry for %010h", line));
    quarantine_clear_all();
    foreach (uid[i]) begin
      probe_chunk(INJECTOR, (i == 2) ? other : line + addr_t'(64 * i), err);
      if (err) begin
        check_fail($sformatf("read of %010h after the quarantine was cleared failed",
                             (i == 2) ? other : line + addr_t'(64 * i)));
      end
    end
    expect_record(INJ_L2_TAG_DOUBLE, SOURCE_L2_TAG, int'(slice_of(line)), line, 10, 18, 1'b1,
                  1'b1);
  end
endtask

// =============================================================================
// Error run
// =============================================================================

// Block of the address in a mismatch of the model, or all ones
function automatic addr_t held_error_block(string text);
  /*verilator no_inline_task*/
  addr_t a;
  for (int i = 0; i + 16 <= text.len(); i++) begin
    if (text.substr(i, i + 5) == " addr ") begin
      if ($sscanf(text.substr(i + 6, i + 15), "%h", a) == 1) return a & ~addr_t'(255);
    end
  end
  return '1;
endfunction

// The model holds its mismatches during the error run, so that a long run
// counts every silent corruption instead of stopping at the first. A missing
// error response returned data where none was allowed, so it counts as one.
function automatic void collect_model_errors();
  /*verilator no_inline_task*/
  foreach (model.held_errors[i]) begin
    string name;
    string text;
    bit false_error;
    false_error = (model.held_errors[i].substr(0, 24) == "unexpected error response");
    if (false_error) begin
      false_error_count++;
      name = clean_block_case.exists(held_error_block(model.held_errors[i])) ?
          "errors.clean_block.false_error" : "errors.false_error";
      text = {"error response the model does not allow: ", model.held_errors[i]};
    end else begin
      silent_count++;
      name = "errors.silent_corruption";
      text = {"silent corruption: ", model.held_errors[i]};
    end
    if (silent_count + false_error_count <= 20) check_failed(name, text);
    else check_errors.push_back({name, ": ", text});
  end
  model.held_errors.delete();
endfunction

// The hang check of the testbench counts any response as progress, so an
// injector request that never completes would go unseen while the random
// traffic runs. Every open request is held to the same bound instead.
task automatic request_age_watch();
  /*verilator no_inline_task*/
  longint first_open[int];
  forever begin
    int closed[$];
    wait_cycles(1000);
    foreach (first_open[uid]) if (!model.open.exists(uid)) closed.push_back(uid);
    foreach (closed[i]) first_open.delete(closed[i]);
    foreach (model.open[uid]) begin
      if (!first_open.exists(uid)) begin
        first_open[uid] = cycle;
      end else if (cycle - first_open[uid] > HANG_CYCLES) begin
        $display("OPEN slice %0d %s", slice_of(model.open[uid].addr),
                 model.describe(model.open[uid]));
        error_figures(1);
        $fatal(1, "hang: request %0d open for %0d cycles in phase %s", uid,
               cycle - first_open[uid], phase);
      end
    end
  end
endtask

function automatic int checked_total();
  int total;
  total = 0;
  foreach (inject_count[k]) total += inject_count[k];
  return total;
endfunction

function automatic int unlogged_total();
  int total;
  total = 0;
  foreach (inject_missing[k]) total += inject_missing[k];
  return total;
endfunction

function automatic void error_figures(int hangs);
  $display("FIGURE errors.injections_checked %0d", checked_total());
  $display("FIGURE errors.silent_corruptions %0d", silent_count);
  $display("FIGURE errors.false_errors %0d", false_error_count);
  $display("FIGURE errors.unlogged %0d", unlogged_total());
  $display("FIGURE errors.hangs %0d", hangs);
  $display("FIGURE errors.not_injected %0d", inject_lost);
endfunction

// Memory keeps its poison and its codes across a reset, which clears the
// marks of the model, so a block of the injection surface that an earlier
// round stored with poison, or with a POISON or reserved code, is marked again
function automatic void taint_failed_blocks();
  /*verilator no_inline_task*/
  for (int n = 0; n < RAS_PITCH * RAS_HEIGHT; n++) begin
    addr_t block;
    bit failed;
    block = surface_base(RAS_SURFACE) + (addr_t'(n) << 8);
    failed = (code_in_memory(RAS_SURFACE, block) >= 4'h8);
    for (int g = 0; g < 32; g++) if (mem_poisoned(block + addr_t'(8 * g))) failed = 1'b1;
    if (failed) taint_block(block);
  end
endfunction

task automatic error_round_setup();
  /*verilator no_inline_task*/
  apb_write(REG_MEM_TIMEOUT, 32'(timeout_units));
  apb_write(REG_IRQ_ENABLE, 32'h1F);
  program_ras_surface();
  taint_failed_blocks();
endtask

// One lane injects until the round or the run has its share
task automatic injection_lane(int c, int thread, int target, int per_round);
  while ((round_claimed < per_round) && (run_claimed < target)) begin
    round_claimed++;
    run_claimed++;
    inject_one(random_kind(), c, thread);
    collect_model_errors();
    last_progress = cycle;
  end
  lanes_running--;
endtask

// Rounds of random traffic on the low clusters while each of the top `lanes`
// clusters injects into its own fresh lines, so several injections are in
// flight on different sets. Each round ends with the record match and a reset
// in traffic.
task automatic error_run();
  /*verilator no_inline_task*/
  int target;
  int per_round;
  int lanes;
  int lane_depth;
  int depth;
  int first_lane;
  int round;
  longint run_begun;
  addr_t latent;
  addr_t latent_word;
  addr_t stalled;
  target = 200;
  void'($value$plusargs("injections=%d", target));
  per_round = 96;
  void'($value$plusargs("per_round=%d", per_round));
  lanes = 4;
  void'($value$plusargs("lanes=%d", lanes));
  lane_depth = 1;
  void'($value$plusargs("lane_depth=%d", lane_depth));
  if ((lane_depth < 1) || (lane_depth > LANE_DEPTH_MAX)) begin
    $fatal(1, "+lane_depth=%0d out of 1 to %0d", lane_depth, LANE_DEPTH_MAX);
  end
  depth = 2;
  void'($value$plusargs("traffic_depth=%d", depth));
  timeout_units = TIMEOUT_UNITS;
  void'($value$plusargs("timeout_units=%d", timeout_units));
  transit_on = $test$plusargs("transit");
  if (transit_on && !TRANSIT_BACKDOORS) begin
    $fatal(1, "+transit needs the transit RAM backdoors, which this testbench does not hold");
  end
  if ((lanes < 1) || (lanes > CLUSTERS - 1)) $fatal(1, "+lanes=%0d out of 1 to %0d", lanes, CLUSTERS - 1);
  first_lane = CLUSTERS - lanes;
  errors_verbose = $test$plusargs("errors_verbose");
  round = 0;
  run_begun = cycle;
  inject_serial = 0;
  inject_lost = 0;
  inject_skipped = 0;
  wbb_long_holds = 0;
  foreach (inject_count[k]) begin
    inject_count[k] = 0;
    inject_missing[k] = 0;
  end
  foreach (lock_held[i]) lock_held[i] = 1'b0;
  silent_count = 0;
  false_error_count = 0;
  model.hold_errors = 1'b1;
  $display("[%0d] error run: %0d injections, %0d a round, lanes on clusters %0d to %0d, %0d a cluster, traffic depth %0d, timeout %0d units, transit RAMs %0s",
           cycle, target, per_round, first_lane, CLUSTERS - 1, lane_depth, depth, timeout_units,
           transit_on ? "on" : "off");
  fork
    request_age_watch();
  join_none
  while (checked_total() < target) begin
    phase = $sformatf("errors round %0d", round);
    error_round_setup();
    random_setup(1'b1);
    for (int c = 0; c < first_lane; c++) core_knobs(c, $urandom_range(50), 50 + $urandom_range(50));
    for (int c = first_lane; c < CLUSTERS; c++) begin
      core_knobs(c, 0, 100);
      zb_knobs(c, 0, 0, 100);
    end
    traffic_stop = 1'b0;
    traffic_pause = 1'b0;
    fork
      begin
        while (!traffic_stop) begin
          @(posedge clk);
          for (int c = 0; c < first_lane; c++) begin
            if (!traffic_pause && (core_queued(c) < depth)) random_core_op(c, 1'b0);
            if ((zb_queued(c) < 2) && ($urandom_range(3) == 0)) random_zb_op(c);
          end
        end
      end
    join_none
    if (round == 0) begin
      case_block_double(1'b1, 0);
      case_block_double(1'b1, 1);
      case_block_double(1'b0, 0);
      case_block_double(1'b0, 1);
      case_block_half_fails();
      case_timeout_then_store();
      case_timeout_release_flush_miss();
      case_release_after_failed_write();
      case_tag_double_pending();
      collect_model_errors();
      drain_records();
    end

    // Lanes take their clusters in turn when they start, and each cluster
    // runs `lane_depth` lanes on waves of their own
    phase = $sformatf("errors round %0d injections", round);
    round_claimed = 0;
    run_claimed = checked_total();
    lane_next = 0;
    lanes_running = lanes * lane_depth;
    record_generation++;
    fork
      record_poll();
    join_none
    for (int l = 0; l < lanes * lane_depth; l++) begin
      fork
        begin
          int n;
          n = lane_next;
          lane_next++;
          injection_lane(first_lane + n % lanes, n / lanes, target, per_round);
        end
      join_none
    end
    while (lanes_running > 0) @(posedge clk);

    // Two injections that the reset at the end of the round crosses, both
    // logged before it: a double-bit error in a dirty line, read once and
    // left in the line, and a read held at memory past its timeout, whose
    // response is still held when the reset comes
    phase = $sformatf("errors round %0d across reset", round);
    latent = inject_line(inject_serial);
    inject_serial++;
    store_line_dirty(INJECTOR, latent);
    wait_cycles(STORE_SETTLE);
    model.taint_line(latent);
    latent_word = latent + addr_t'(8 * $urandom_range(15));
    if (l2_data_inject(latent_word, 1'b1)) begin
      bit err;
      probe_chunk(INJECTOR, latent_word, err);
      if (!err) begin
        check_fail($sformatf("read of a sector with a dirty double-bit error at %010h succeeded",
                             latent_word));
      end
      expect_record(INJ_RESET_DIRTY_DOUBLE, SOURCE_L2_DATA, int'(slice_of(latent)), latent_word, 7,
                    39, 1'b1, 1'b1);
    end else begin
      inject_lost++;
      check_fail($sformatf("injection across reset at %010h: no L2 entry holds the line", latent));
    end
    stalled = inject_line(inject_serial);
    inject_serial++;
    model.taint_line(stalled);
    mem_hold_read(stalled, 1'b1);
    begin
      bit err;
      probe_load(INJECTOR, stalled, err);
      if (!err) begin
        check_fail($sformatf("read of %010h held past the timeout returned no error", stalled));
      end
    end
    expect_record(INJ_RESET_READ_TIMEOUT, SOURCE_TIMEOUT, int'(slice_of(stalled)), stalled, 7, 39,
                  1'b1, 1'b1);
    collect_model_errors();
    phase = $sformatf("errors round %0d records", round);
    record_generation++;
    traffic_stop = 1'b1;
    wait_all_idle();
    wait_cycles(100);
    wbb_room_check("at the end of the round");
    collect_model_errors();
    match_records();
    quarantine_sweep();

    // A double-bit error in a control field is fatal to its unit, so it comes
    // last and the reset below is the block reset that it needs. Every
    // request the unit can still identify may fail, and the one whose fields
    // were lost may never complete.
    if (transit_on) begin
      addr_t fatal_line;
      int ram;
      int unit;
      logic [31:0] status;
      longint begun;
      phase = $sformatf("errors round %0d fatal transit error", round);
      fatal_line = inject_line(inject_serial);
      inject_serial++;
      for (int s = 0; s < 4; s++) model.taint_slice(inject_line_in_slice(0, s));
      void'(core_load(INJECTOR, 2, fatal_line, MTYPE_AGENT, SCOPE_AGENT));
      transit_inject(INJECTOR, fatal_line, 1'b0, 1'b1, 1'b1, ram, unit);
      if (ram < 0) begin
        inject_lost++;
        check_fail($sformatf("fatal transit injection on %010h: no transit RAM held the request",
                             fatal_line));
      end else begin
        begun = cycle;
        status = '0;
        while (!status[5] && (cycle - begun < FATAL_BUDGET)) apb_read(REG_IRQ_STATUS, status);
        if (!status[5]) begin
          check_fail($sformatf(
                     "IRQ_STATUS bit 5 not set %0d cycles after a control double-bit in RAM %02h",
                     FATAL_BUDGET, ram));
        end
        expect_record(INJ_TRANSIT_CONTROL_DOUBLE, SOURCE_TRANSIT_FATAL, unit, fatal_line, 40, 39,
                      1'b1, 1'b1, -1, ram);
        match_records();
      end
    end

    // Reset in traffic
    for (int c = 0; c < CLUSTERS; c++) if (core_queued(c) < 4) random_core_op(c, 1'b0);
    wait_cycles(100 + $urandom_range(40));
    collect_model_errors();
    reset_block(1 + $urandom_range(20), 1'b1, 1'b1);
    expect_named(REG_CE_COUNT, 32'hFFFF_FFFF, 32'h0, "CE_COUNT after reset");
    expect_named(REG_UE_COUNT, 32'hFFFF_FFFF, 32'h0, "UE_COUNT after reset");
    expect_named(REG_ERRQ_STATUS, 32'hFFFF_FFFF, 32'h0, "ERRQ_STATUS after reset");
    for (int s = 0; s < 4; s++) begin
      expect_named(REG_QUAR_BASE + 16'(s * 256), 32'hFFFF_FFFF, 32'h0, "QUAR_VALID after reset");
    end
    memory_clear_injections();

    // The reset dropped the poisoned line and the held response, so each
    // line reads memory's value and nothing is logged. A write-back of the
    // poisoned line before the reset would have stored its poison, which
    // then fails the read.
    begin
      bit err;
      for (int k = 0; k < 16; k++) if (mem_poisoned(latent + addr_t'(8 * k))) model.taint_line(latent);
      probe_load(INJECTOR, latent, err);
      if (err && !model.may_fail(latent)) begin
        check_fail($sformatf("read of %010h after a reset dropped its dirty double-bit failed",
                             latent));
      end
      probe_load(INJECTOR, stalled, err);
      if (err) check_fail($sformatf("read of %010h after a reset dropped its stalled fill failed",
                                    stalled));
      wait_cycles(8);
      expect_named(REG_CE_COUNT, 32'hFFFF_FFFF, 32'h0, "CE_COUNT after the reads across reset");
      if (!model.may_fail(latent)) begin
        expect_named(REG_UE_COUNT, 32'hFFFF_FFFF, 32'h0, "UE_COUNT after the reads across reset");
      end
      collect_model_errors();
    end
    round++;
    $display("ROUND %0d done at cycle %0d: %0d injections checked, %0d silent corruptions, %0d false errors, %0d not logged, %0d not injected, %0d records, %0d check failures",
             round, cycle, checked_total(), silent_count, false_error_count, unlogged_total(),
             inject_lost, total_records, check_errors.size());
  end
  random_setup(1'b0);
  collect_model_errors();
  model.hold_errors = 1'b0;
  for (int k = 0; k < INJ_KINDS; k++) begin
    inject_kind_e kind;
    kind = inject_kind_e'(k);
    $display("INJECTIONS %-26s %6d, not logged %0d", kind.name(), inject_count[k],
             inject_missing[k]);
  end
  $display("[%0d] error run: %0d rounds, %0d cycles, %0d serials, %0d skipped for want of a fresh block, %0d records read, %0d long AW holds",
           cycle, round, cycle - run_begun, inject_serial, inject_skipped, total_records,
           wbb_long_holds);
  error_figures(0);
endtask

// =============================================================================
// Scrubber run
// =============================================================================

task automatic scrub_run();
  /*verilator no_inline_task*/
  addr_t lines[$];
  logic [L2_WORD_W-1:0] clean[$];
  logic [31:0] ce;
  logic [31:0] ue;
  longint begun;
  phase = "scrub";
  inject_serial = 0;
  for (int i = 0; i < 16; i++) begin
    addr_t line;
    line = inject_line_in_slice(inject_serial, i % 4) - INJECT_BASE + SCRUB_BASE;
    inject_serial++;
    if (i % 2) store_line_dirty(INJECTOR, line);
    else load_line_clean(INJECTOR, line);
    lines.push_back(line + addr_t'(8 * $urandom_range(15)));
  end
  settle(SCOPE_AGENT);
  foreach (lines[i]) begin
    int way;
    int bank;
    int row;
    logic [8:0] set;
    set = lines[i][18:10];
    way = l2_find_way(lines[i]);
    if (way < 0) begin
      check_fail($sformatf("scrub line %010h not found in the L2 tags", lines[i]));
      continue;
    end
    bank = 2 * (way % 2) + int'(lines[i][6]);
    row = int'(set) * 8 + way / 2;
    clean.push_back(l2_data_peek(int'(slice_of(lines[i])), bank, int'(lines[i][5:3]), row));
    l2_data_poke(int'(slice_of(lines[i])), bank, int'(lines[i][5:3]), row,
                 clean[$] ^ flip_mask(L2_WORD_W, 1'b0));
    expect_record(INJ_L2_DATA_SINGLE_CLEAN, SOURCE_SCRUB, int'(slice_of(lines[i])), lines[i], 7,
                  39, 1'b1, 1'b0);
  end

  // Traffic elsewhere while the scrubber walks
  apb_write(REG_SCRUB_CTRL, {24'd4, 8'h01});
  random_setup(1'b0);
  begun = cycle;
  ce = 0;
  while ((ce < 32'(clean.size())) && (cycle - begun < SCRUB_BUDGET)) begin
    for (int c = 0; c < INJECTOR; c++) if (core_queued(c) < 2) random_core_op(c, 1'b0);
    wait_cycles(200);
    apb_read(REG_CE_COUNT, ce);
    last_progress = cycle;
  end
  wait_all_idle();
  $display("FIGURE scrub corrected %0d of %0d in %0d cycles", ce, clean.size(), cycle - begun);
  apb_read(REG_UE_COUNT, ue);
  if (ue != 0) check_fail($sformatf("UE_COUNT %0d after single-bit scrub errors", ue));
  if (ce < 32'(clean.size())) begin
    check_fail($sformatf("scrubber corrected %0d of %0d errors in %0d cycles", ce, clean.size(),
                         SCRUB_BUDGET));
  end
  match_records();

  // Later reads return the right data, and nothing more is counted
  apb_write(REG_SCRUB_CTRL, 32'h0);
  foreach (lines[i]) begin
    bit err;
    probe_chunk(INJECTOR, lines[i], err);
    if (err) check_fail($sformatf("read of scrubbed %010h failed", lines[i]));
  end
  wait_cycles(5000);
  expect_named(REG_CE_COUNT, 32'hFFFF_FFFF, 32'h0, "CE_COUNT after the scrub check");
endtask

// =============================================================================
// Reset run
// =============================================================================

task automatic reset_run();
  /*verilator no_inline_task*/
  logic [31:0] data;
  for (int round = 0; round < 4; round++) begin
    int cycles;
    phase = $sformatf("reset round %0d", round);
    random_setup(1'b1);
    cycles = 200 + $urandom_range(800);
    repeat (cycles) begin
      @(posedge clk);
      for (int c = 0; c < CLUSTERS; c++) begin
        if (core_queued(c) < 4) random_core_op(c, 1'b0);
        if ((zb_queued(c) < 2) && ($urandom_range(3) == 0)) random_zb_op(c);
      end
    end
    apb_write(REG_SCRUB_CTRL, {24'd1, 8'h01});
    apb_write(REG_MAINT_START_LO, AGENT_BASE[31:0]);
    apb_write(REG_MAINT_START_HI, {24'd0, AGENT_BASE[39:32]});
    apb_write(REG_MAINT_END_LO, AGENT_BASE[31:0] + 32'(POOL_LINES * 128));
    apb_write(REG_MAINT_END_HI, {24'd0, AGENT_BASE[39:32]});
    apb_write(REG_MAINT_CMD, 32'h8000_0000 | ((round % 2) ? 32'd3 : 32'd1));
    apb_read(REG_MAINT_STATUS, data);
    if (!data[0]) $display("[%0d] maintenance already done before the reset", cycle);
    repeat ($urandom_range(200)) begin
      @(posedge clk);
      for (int c = 0; c < CLUSTERS; c++) if (core_queued(c) < 4) random_core_op(c, 1'b0);
    end
    reset_block(1 + $urandom_range(30), 1'b1, 1'b1);
    expect_named(REG_MAINT_STATUS, 32'hFFFF_FFFF, 32'h0, "MAINT_STATUS after reset");
    expect_named(REG_SCRUB_CTRL, 32'hFFFF_FFFF, 32'h0, "SCRUB_CTRL after reset");
    expect_named(REG_IRQ_STATUS, 32'hFFFF_FFFF, 32'h0, "IRQ_STATUS after reset");
    expect_named(REG_STATUS, 32'hFFFF_FFFF, 32'h1, "STATUS after reset");
    check_registers();
    random_setup(1'b0);
  end
  random_traffic(traffic(600), 1'b1, 1'b0);
  final_image();
endtask
