// =============================================================================
// thb_l1_array_backdoor.svh
// L1 tag and data RAM peek and poke
// =============================================================================

// Included inside a testbench module that defines L1A_WAY(way) as the path to
// one way of thb_l1_array (its gen_way block).

// Tag RAM row: even parity over the tag, then the 28-bit tag
function automatic logic [28:0] tag_peek(int way, int row);
  logic [28:0] value;
  case (way)
    0: value = `L1A_WAY(0).u_tag_ram.mem_reg[row];
    1: value = `L1A_WAY(1).u_tag_ram.mem_reg[row];
    2: value = `L1A_WAY(2).u_tag_ram.mem_reg[row];
    3: value = `L1A_WAY(3).u_tag_ram.mem_reg[row];
    4: value = `L1A_WAY(4).u_tag_ram.mem_reg[row];
    5: value = `L1A_WAY(5).u_tag_ram.mem_reg[row];
    6: value = `L1A_WAY(6).u_tag_ram.mem_reg[row];
    7: value = `L1A_WAY(7).u_tag_ram.mem_reg[row];
    default: value = 'x;
  endcase
  return value;
endfunction

function automatic void tag_poke(int way, int row, logic [28:0] value);
  case (way)
    0: `L1A_WAY(0).u_tag_ram.mem_reg[row] = value;
    1: `L1A_WAY(1).u_tag_ram.mem_reg[row] = value;
    2: `L1A_WAY(2).u_tag_ram.mem_reg[row] = value;
    3: `L1A_WAY(3).u_tag_ram.mem_reg[row] = value;
    4: `L1A_WAY(4).u_tag_ram.mem_reg[row] = value;
    5: `L1A_WAY(5).u_tag_ram.mem_reg[row] = value;
    6: `L1A_WAY(6).u_tag_ram.mem_reg[row] = value;
    7: `L1A_WAY(7).u_tag_ram.mem_reg[row] = value;
    default: ;
  endcase
endfunction

// Data RAM row {set, chunk}: one parity bit per byte above the 64 bytes
function automatic logic [575:0] data_peek(int way, int row);
  logic [575:0] value;
  case (way)
    0: value = `L1A_WAY(0).u_data_ram.mem_reg[row];
    1: value = `L1A_WAY(1).u_data_ram.mem_reg[row];
    2: value = `L1A_WAY(2).u_data_ram.mem_reg[row];
    3: value = `L1A_WAY(3).u_data_ram.mem_reg[row];
    4: value = `L1A_WAY(4).u_data_ram.mem_reg[row];
    5: value = `L1A_WAY(5).u_data_ram.mem_reg[row];
    6: value = `L1A_WAY(6).u_data_ram.mem_reg[row];
    7: value = `L1A_WAY(7).u_data_ram.mem_reg[row];
    default: value = 'x;
  endcase
  return value;
endfunction

function automatic void data_poke(int way, int row, logic [575:0] value);
  case (way)
    0: `L1A_WAY(0).u_data_ram.mem_reg[row] = value;
    1: `L1A_WAY(1).u_data_ram.mem_reg[row] = value;
    2: `L1A_WAY(2).u_data_ram.mem_reg[row] = value;
    3: `L1A_WAY(3).u_data_ram.mem_reg[row] = value;
    4: `L1A_WAY(4).u_data_ram.mem_reg[row] = value;
    5: `L1A_WAY(5).u_data_ram.mem_reg[row] = value;
    6: `L1A_WAY(6).u_data_ram.mem_reg[row] = value;
    7: `L1A_WAY(7).u_data_ram.mem_reg[row] = value;
    default: ;
  endcase
endfunction
