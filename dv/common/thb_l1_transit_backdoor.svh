// =============================================================================
// thb_l1_transit_backdoor.svh
// L1 transit RAM peek, poke and bit flips
// =============================================================================

// Included inside a testbench module that defines L1T_UNIT as the path to one
// thb_l1 instance. A flip takes one bit position, or two for a double-bit
// error, both in the same code word.

// Merged-request RAM of slot s, row = MSHR: SECDED check bits 23:18, then the
// entry (tag 8:0, wavefront 14:9, chunk 15, epoch 16, acquire 17)
function automatic logic [23:0] mshr_slot_peek(int slot, int row);
  logic [23:0] value;
  case (slot)
    0: value = `L1T_UNIT.u_mshr.gen_slot[0].u_slot_ram.mem_reg[row];
    1: value = `L1T_UNIT.u_mshr.gen_slot[1].u_slot_ram.mem_reg[row];
    2: value = `L1T_UNIT.u_mshr.gen_slot[2].u_slot_ram.mem_reg[row];
    3: value = `L1T_UNIT.u_mshr.gen_slot[3].u_slot_ram.mem_reg[row];
    4: value = `L1T_UNIT.u_mshr.gen_slot[4].u_slot_ram.mem_reg[row];
    5: value = `L1T_UNIT.u_mshr.gen_slot[5].u_slot_ram.mem_reg[row];
    6: value = `L1T_UNIT.u_mshr.gen_slot[6].u_slot_ram.mem_reg[row];
    7: value = `L1T_UNIT.u_mshr.gen_slot[7].u_slot_ram.mem_reg[row];
    default: value = 'x;
  endcase
  return value;
endfunction

function automatic void mshr_slot_poke(int slot, int row, logic [23:0] value);
  case (slot)
    0: `L1T_UNIT.u_mshr.gen_slot[0].u_slot_ram.mem_reg[row] = value;
    1: `L1T_UNIT.u_mshr.gen_slot[1].u_slot_ram.mem_reg[row] = value;
    2: `L1T_UNIT.u_mshr.gen_slot[2].u_slot_ram.mem_reg[row] = value;
    3: `L1T_UNIT.u_mshr.gen_slot[3].u_slot_ram.mem_reg[row] = value;
    4: `L1T_UNIT.u_mshr.gen_slot[4].u_slot_ram.mem_reg[row] = value;
    5: `L1T_UNIT.u_mshr.gen_slot[5].u_slot_ram.mem_reg[row] = value;
    6: `L1T_UNIT.u_mshr.gen_slot[6].u_slot_ram.mem_reg[row] = value;
    7: `L1T_UNIT.u_mshr.gen_slot[7].u_slot_ram.mem_reg[row] = value;
    default: ;
  endcase
endfunction

function automatic void mshr_slot_flip(int slot, int row, int first, int second = -1);
  logic [23:0] value = mshr_slot_peek(slot, row);
  value[first] = !value[first];
  if (second >= 0) value[second] = !value[second];
  mshr_slot_poke(slot, row, value);
endfunction

// Transit beat rows (WCB data, scope acquire data): eight granules of 73 bits,
// each data 63:0, poison 64 and SECDED check bits 72:65
function automatic int transit_bit(int granule, int position);
  return granule * 73 + position;
endfunction

// WCB data RAM, row {entry, chunk}
function automatic logic [583:0] wcb_data_peek(int row);
  return `L1T_UNIT.u_back.u_wcb.u_data_ram.mem_reg[row];
endfunction

function automatic void wcb_data_flip(int row, int first, int second = -1);
  logic [583:0] value = `L1T_UNIT.u_back.u_wcb.u_data_ram.mem_reg[row];
  value[first] = !value[first];
  if (second >= 0) value[second] = !value[second];
  `L1T_UNIT.u_back.u_wcb.u_data_ram.mem_reg[row] = value;
endfunction

// Scope acquire RAM, row = wavefront
function automatic logic [583:0] scope_acq_peek(int wave);
  return `L1T_UNIT.u_back.u_scope.u_acq_ram.mem_reg[wave];
endfunction

function automatic void scope_acq_flip(int wave, int first, int second = -1);
  logic [583:0] value = `L1T_UNIT.u_back.u_scope.u_acq_ram.mem_reg[wave];
  value[first] = !value[first];
  if (second >= 0) value[second] = !value[second];
  `L1T_UNIT.u_back.u_scope.u_acq_ram.mem_reg[wave] = value;
endfunction

// Fill buffer data, flops: chunk c at bits 512c+511 to 512c, byte parity
// kept beside it
function automatic void fill_buffer_flip(int buffer, int first, int second = -1);
  logic [1023:0] value = `L1T_UNIT.u_mshr.buf_data_reg[buffer];
  value[first] = !value[first];
  if (second >= 0) value[second] = !value[second];
  `L1T_UNIT.u_mshr.buf_data_reg[buffer] = value;
endfunction
