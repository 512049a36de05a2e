// =============================================================================
// thb_l2_data_backdoor.svh
// Word RAM peek and poke for data array tests
// =============================================================================

// Included inside a testbench module that defines L2D_MEM(bank, word) as the
// path to one word RAM array and WORDS as the words per bank row.

function automatic logic [71:0] peek(int bank, int word, int row);
  logic [71:0] value;
  case (bank * WORDS + word)
    0: value = `L2D_MEM(0, 0) [row];
    1: value = `L2D_MEM(0, 1) [row];
    2: value = `L2D_MEM(0, 2) [row];
    3: value = `L2D_MEM(0, 3) [row];
    4: value = `L2D_MEM(0, 4) [row];
    5: value = `L2D_MEM(0, 5) [row];
    6: value = `L2D_MEM(0, 6) [row];
    7: value = `L2D_MEM(0, 7) [row];
    8: value = `L2D_MEM(1, 0) [row];
    9: value = `L2D_MEM(1, 1) [row];
    10: value = `L2D_MEM(1, 2) [row];
    11: value = `L2D_MEM(1, 3) [row];
    12: value = `L2D_MEM(1, 4) [row];
    13: value = `L2D_MEM(1, 5) [row];
    14: value = `L2D_MEM(1, 6) [row];
    15: value = `L2D_MEM(1, 7) [row];
    16: value = `L2D_MEM(2, 0) [row];
    17: value = `L2D_MEM(2, 1) [row];
    18: value = `L2D_MEM(2, 2) [row];
    19: value = `L2D_MEM(2, 3) [row];
    20: value = `L2D_MEM(2, 4) [row];
    21: value = `L2D_MEM(2, 5) [row];
    22: value = `L2D_MEM(2, 6) [row];
    23: value = `L2D_MEM(2, 7) [row];
    24: value = `L2D_MEM(3, 0) [row];
    25: value = `L2D_MEM(3, 1) [row];
    26: value = `L2D_MEM(3, 2) [row];
    27: value = `L2D_MEM(3, 3) [row];
    28: value = `L2D_MEM(3, 4) [row];
    29: value = `L2D_MEM(3, 5) [row];
    30: value = `L2D_MEM(3, 6) [row];
    31: value = `L2D_MEM(3, 7) [row];
    default: value = 'x;
  endcase
  return value;
endfunction

function automatic void poke(int bank, int word, int row, logic [71:0] value);
  case (bank * WORDS + word)
    0: `L2D_MEM(0, 0) [row] = value;
    1: `L2D_MEM(0, 1) [row] = value;
    2: `L2D_MEM(0, 2) [row] = value;
    3: `L2D_MEM(0, 3) [row] = value;
    4: `L2D_MEM(0, 4) [row] = value;
    5: `L2D_MEM(0, 5) [row] = value;
    6: `L2D_MEM(0, 6) [row] = value;
    7: `L2D_MEM(0, 7) [row] = value;
    8: `L2D_MEM(1, 0) [row] = value;
    9: `L2D_MEM(1, 1) [row] = value;
    10: `L2D_MEM(1, 2) [row] = value;
    11: `L2D_MEM(1, 3) [row] = value;
    12: `L2D_MEM(1, 4) [row] = value;
    13: `L2D_MEM(1, 5) [row] = value;
    14: `L2D_MEM(1, 6) [row] = value;
    15: `L2D_MEM(1, 7) [row] = value;
    16: `L2D_MEM(2, 0) [row] = value;
    17: `L2D_MEM(2, 1) [row] = value;
    18: `L2D_MEM(2, 2) [row] = value;
    19: `L2D_MEM(2, 3) [row] = value;
    20: `L2D_MEM(2, 4) [row] = value;
    21: `L2D_MEM(2, 5) [row] = value;
    22: `L2D_MEM(2, 6) [row] = value;
    23: `L2D_MEM(2, 7) [row] = value;
    24: `L2D_MEM(3, 0) [row] = value;
    25: `L2D_MEM(3, 1) [row] = value;
    26: `L2D_MEM(3, 2) [row] = value;
    27: `L2D_MEM(3, 3) [row] = value;
    28: `L2D_MEM(3, 4) [row] = value;
    29: `L2D_MEM(3, 5) [row] = value;
    30: `L2D_MEM(3, 6) [row] = value;
    31: `L2D_MEM(3, 7) [row] = value;
    default: ;
  endcase
endfunction
