// =============================================================================
// tb_top_backdoor.svh
// SRAM peek and poke through the RAM wrappers
// =============================================================================

`define THB_L2_TAG_MEM(S, B, W) u_dut.g_slice[S].u_slice.u_tag.u_ram.gen_bank[B].gen_way[W].u_ram.mem_reg
`define THB_L2_DATA_MEM(S, B, W) u_dut.g_slice[S].u_slice.u_data.gen_bank[B].u_bank.gen_word[W].u_ram.mem_reg
`define THB_L1_TAG_MEM(C, W) u_dut.g_cluster[C].u_l1.u_array.gen_way[W].u_tag_ram.mem_reg
`define THB_L1_DATA_MEM(C, W) u_dut.g_cluster[C].u_l1.u_array.gen_way[W].u_data_ram.mem_reg
`define THB_L1_VALID(C) u_dut.g_cluster[C].u_l1.u_array.valid_reg
`define THB_META_TAG_MEM(S, W) u_dut.g_slice[S].u_slice.u_meta.u_pipe.gen_way[W].u_ram.mem_reg
`define THB_META_DATA_MEM(S, W) u_dut.g_slice[S].u_slice.u_meta.u_data.gen_word[W].u_ram.mem_reg
`define THB_WBB_MEM(S) u_dut.g_slice[S].u_slice.u_mif.u_wbb.u_data.mem_reg
`define THB_L2_SET_WORD_MEM(S) u_dut.g_slice[S].u_slice.u_tag.u_ram.u_words.mem_reg

localparam int L2_TAG_CODED_W = `THB_TE_CODED_W;
localparam int L2_WORD_W = `THB_ECC64_CODED_W;
localparam int L1_TAG_W = 29;
localparam int L1_DATA_W = 576;
localparam int META_TAG_W = 37;
localparam int WBB_ROW_W = 656;
localparam int L2_SET_WORD_CODED_W = 29;

// =============================================================================
// L2 tag banks, 4 slices by 4 banks by 16 ways
// =============================================================================

function automatic logic [L2_TAG_CODED_W-1:0] l2_tag_peek(int slice, int bank, int way, int row);
  /*verilator no_inline_task*/
  logic [L2_TAG_CODED_W-1:0] value;
  case (slice * 64 + bank * 16 + way)
    0: value = `THB_L2_TAG_MEM(0, 0, 0) [row];
    1: value = `THB_L2_TAG_MEM(0, 0, 1) [row];
    2: value = `THB_L2_TAG_MEM(0, 0, 2) [row];
    3: value = `THB_L2_TAG_MEM(0, 0, 3) [row];
    4: value = `THB_L2_TAG_MEM(0, 0, 4) [row];
    5: value = `THB_L2_TAG_MEM(0, 0, 5) [row];
    6: value = `THB_L2_TAG_MEM(0, 0, 6) [row];
    7: value = `THB_L2_TAG_MEM(0, 0, 7) [row];
    8: value = `THB_L2_TAG_MEM(0, 0, 8) [row];
    9: value = `THB_L2_TAG_MEM(0, 0, 9) [row];
    10: value = `THB_L2_TAG_MEM(0, 0, 10) [row];
    11: value = `THB_L2_TAG_MEM(0, 0, 11) [row];
    12: value = `THB_L2_TAG_MEM(0, 0, 12) [row];
    13: value = `THB_L2_TAG_MEM(0, 0, 13) [row];
    14: value = `THB_L2_TAG_MEM(0, 0, 14) [row];
    15: value = `THB_L2_TAG_MEM(0, 0, 15) [row];
    16: value = `THB_L2_TAG_MEM(0, 1, 0) [row];
    17: value = `THB_L2_TAG_MEM(0, 1, 1) [row];
    18: value = `THB_L2_TAG_MEM(0, 1, 2) [row];
    19: value = `THB_L2_TAG_MEM(0, 1, 3) [row];
    20: value = `THB_L2_TAG_MEM(0, 1, 4) [row];
    21: value = `THB_L2_TAG_MEM(0, 1, 5) [row];
    22: value = `THB_L2_TAG_MEM(0, 1, 6) [row];
    23: value = `THB_L2_TAG_MEM(0, 1, 7) [row];
    24: value = `THB_L2_TAG_MEM(0, 1, 8) [row];
    25: value = `THB_L2_TAG_MEM(0, 1, 9) [row];
    26: value = `THB_L2_TAG_MEM(0, 1, 10) [row];
    27: value = `THB_L2_TAG_MEM(0, 1, 11) [row];
    28: value = `THB_L2_TAG_MEM(0, 1, 12) [row];
    29: value = `THB_L2_TAG_MEM(0, 1, 13) [row];
    30: value = `THB_L2_TAG_MEM(0, 1, 14) [row];
    31: value = `THB_L2_TAG_MEM(0, 1, 15) [row];
    32: value = `THB_L2_TAG_MEM(0, 2, 0) [row];
    33: value = `THB_L2_TAG_MEM(0, 2, 1) [row];
    34: value = `THB_L2_TAG_MEM(0, 2, 2) [row];
    35: value = `THB_L2_TAG_MEM(0, 2, 3) [row];
    36: value = `THB_L2_TAG_MEM(0, 2, 4) [row];
    37: value = `THB_L2_TAG_MEM(0, 2, 5) [row];
    38: value = `THB_L2_TAG_MEM(0, 2, 6) [row];
    39: value = `THB_L2_TAG_MEM(0, 2, 7) [row];
    40: value = `THB_L2_TAG_MEM(0, 2, 8) [row];
    41: value = `THB_L2_TAG_MEM(0, 2, 9) [row];
    42: value = `THB_L2_TAG_MEM(0, 2, 10) [row];
    43: value = `THB_L2_TAG_MEM(0, 2, 11) [row];
    44: value = `THB_L2_TAG_MEM(0, 2, 12) [row];
    45: value = `THB_L2_TAG_MEM(0, 2, 13) [row];
    46: value = `THB_L2_TAG_MEM(0, 2, 14) [row];
    47: value = `THB_L2_TAG_MEM(0, 2, 15) [row];
    48: value = `THB_L2_TAG_MEM(0, 3, 0) [row];
    49: value = `THB_L2_TAG_MEM(0, 3, 1) [row];
    50: value = `THB_L2_TAG_MEM(0, 3, 2) [row];
    51: value = `THB_L2_TAG_MEM(0, 3, 3) [row];
    52: value = `THB_L2_TAG_MEM(0, 3, 4) [row];
    53: value = `THB_L2_TAG_MEM(0, 3, 5) [row];
    54: value = `THB_L2_TAG_MEM(0, 3, 6) [row];
    55: value = `THB_L2_TAG_MEM(0, 3, 7) [row];
    56: value = `THB_L2_TAG_MEM(0, 3, 8) [row];
    57: value = `THB_L2_TAG_MEM(0, 3, 9) [row];
    58: value = `THB_L2_TAG_MEM(0, 3, 10) [row];
    59: value = `THB_L2_TAG_MEM(0, 3, 11) [row];
    60: value = `THB_L2_TAG_MEM(0, 3, 12) [row];
    61: value = `THB_L2_TAG_MEM(0, 3, 13) [row];
    62: value = `THB_L2_TAG_MEM(0, 3, 14) [row];
    63: value = `THB_L2_TAG_MEM(0, 3, 15) [row];
    64: value = `THB_L2_TAG_MEM(1, 0, 0) [row];
    65: value = `THB_L2_TAG_MEM(1, 0, 1) [row];
    66: value = `THB_L2_TAG_MEM(1, 0, 2) [row];
    67: value = `THB_L2_TAG_MEM(1, 0, 3) [row];
    68: value = `THB_L2_TAG_MEM(1, 0, 4) [row];
    69: value = `THB_L2_TAG_MEM(1, 0, 5) [row];
    70: value = `THB_L2_TAG_MEM(1, 0, 6) [row];
    71: value = `THB_L2_TAG_MEM(1, 0, 7) [row];
    72: value = `THB_L2_TAG_MEM(1, 0, 8) [row];
    73: value = `THB_L2_TAG_MEM(1, 0, 9) [row];
    74: value = `THB_L2_TAG_MEM(1, 0, 10) [row];
    75: value = `THB_L2_TAG_MEM(1, 0, 11) [row];
    76: value = `THB_L2_TAG_MEM(1, 0, 12) [row];
    77: value = `THB_L2_TAG_MEM(1, 0, 13) [row];
    78: value = `THB_L2_TAG_MEM(1, 0, 14) [row];
    79: value = `THB_L2_TAG_MEM(1, 0, 15) [row];
    80: value = `THB_L2_TAG_MEM(1, 1, 0) [row];
    81: value = `THB_L2_TAG_MEM(1, 1, 1) [row];
    82: value = `THB_L2_TAG_MEM(1, 1, 2) [row];
    83: value = `THB_L2_TAG_MEM(1, 1, 3) [row];
    84: value = `THB_L2_TAG_MEM(1, 1, 4) [row];
    85: value = `THB_L2_TAG_MEM(1, 1, 5) [row];
    86: value = `THB_L2_TAG_MEM(1, 1, 6) [row];
    87: value = `THB_L2_TAG_MEM(1, 1, 7) [row];
    88: value = `THB_L2_TAG_MEM(1, 1, 8) [row];
    89: value = `THB_L2_TAG_MEM(1, 1, 9) [row];
    90: value = `THB_L2_TAG_MEM(1, 1, 10) [row];
    91: value = `THB_L2_TAG_MEM(1, 1, 11) [row];
    92: value = `THB_L2_TAG_MEM(1, 1, 12) [row];
    93: value = `THB_L2_TAG_MEM(1, 1, 13) [row];
    94: value = `THB_L2_TAG_MEM(1, 1, 14) [row];
    95: value = `THB_L2_TAG_MEM(1, 1, 15) [row];
    96: value = `THB_L2_TAG_MEM(1, 2, 0) [row];
    97: value = `THB_L2_TAG_MEM(1, 2, 1) [row];
    98: value = `THB_L2_TAG_MEM(1, 2, 2) [row];
    99: value = `THB_L2_TAG_MEM(1, 2, 3) [row];
    100: value = `THB_L2_TAG_MEM(1, 2, 4) [row];
    101: value = `THB_L2_TAG_MEM(1, 2, 5) [row];
    102: value = `THB_L2_TAG_MEM(1, 2, 6) [row];
    103: value = `THB_L2_TAG_MEM(1, 2, 7) [row];
    104: value = `THB_L2_TAG_MEM(1, 2, 8) [row];
    105: value = `THB_L2_TAG_MEM(1, 2, 9) [row];
    106: value = `THB_L2_TAG_MEM(1, 2, 10) [row];
    107: value = `THB_L2_TAG_MEM(1, 2, 11) [row];
    108: value = `THB_L2_TAG_MEM(1, 2, 12) [row];
    109: value = `THB_L2_TAG_MEM(1, 2, 13) [row];
    110: value = `THB_L2_TAG_MEM(1, 2, 14) [row];
    111: value = `THB_L2_TAG_MEM(1, 2, 15) [row];
    112: value = `THB_L2_TAG_MEM(1, 3, 0) [row];
    113: value = `THB_L2_TAG_MEM(1, 3, 1) [row];
    114: value = `THB_L2_TAG_MEM(1, 3, 2) [row];
    115: value = `THB_L2_TAG_MEM(1, 3, 3) [row];
    116: value = `THB_L2_TAG_MEM(1, 3, 4) [row];
    117: value = `THB_L2_TAG_MEM(1, 3, 5) [row];
    118: value = `THB_L2_TAG_MEM(1, 3, 6) [row];
    119: value = `THB_L2_TAG_MEM(1, 3, 7) [row];
    120: value = `THB_L2_TAG_MEM(1, 3, 8) [row];
    121: value = `THB_L2_TAG_MEM(1, 3, 9) [row];
    122: value = `THB_L2_TAG_MEM(1, 3, 10) [row];
    123: value = `THB_L2_TAG_MEM(1, 3, 11) [row];
    124: value = `THB_L2_TAG_MEM(1, 3, 12) [row];
    125: value = `THB_L2_TAG_MEM(1, 3, 13) [row];
    126: value = `THB_L2_TAG_MEM(1, 3, 14) [row];
    127: value = `THB_L2_TAG_MEM(1, 3, 15) [row];
    128: value = `THB_L2_TAG_MEM(2, 0, 0) [row];
    129: value = `THB_L2_TAG_MEM(2, 0, 1) [row];
    130: value = `THB_L2_TAG_MEM(2, 0, 2) [row];
    131: value = `THB_L2_TAG_MEM(2, 0, 3) [row];
    132: value = `THB_L2_TAG_MEM(2, 0, 4) [row];
    133: value = `THB_L2_TAG_MEM(2, 0, 5) [row];
    134: value = `THB_L2_TAG_MEM(2, 0, 6) [row];
    135: value = `THB_L2_TAG_MEM(2, 0, 7) [row];
    136: value = `THB_L2_TAG_MEM(2, 0, 8) [row];
    137: value = `THB_L2_TAG_MEM(2, 0, 9) [row];
    138: value = `THB_L2_TAG_MEM(2, 0, 10) [row];
    139: value = `THB_L2_TAG_MEM(2, 0, 11) [row];
    140: value = `THB_L2_TAG_MEM(2, 0, 12) [row];
    141: value = `THB_L2_TAG_MEM(2, 0, 13) [row];
    142: value = `THB_L2_TAG_MEM(2, 0, 14) [row];
    143: value = `THB_L2_TAG_MEM(2, 0, 15) [row];
    144: value = `THB_L2_TAG_MEM(2, 1, 0) [row];
    145: value = `THB_L2_TAG_MEM(2, 1, 1) [row];
    146: value = `THB_L2_TAG_MEM(2, 1, 2) [row];
    147: value = `THB_L2_TAG_MEM(2, 1, 3) [row];
    148: value = `THB_L2_TAG_MEM(2, 1, 4) [row];
    149: value = `THB_L2_TAG_MEM(2, 1, 5) [row];
    150: value = `THB_L2_TAG_MEM(2, 1, 6) [row];
    151: value = `THB_L2_TAG_MEM(2, 1, 7) [row];
    152: value = `THB_L2_TAG_MEM(2, 1, 8) [row];
    153: value = `THB_L2_TAG_MEM(2, 1, 9) [row];
    154: value = `THB_L2_TAG_MEM(2, 1, 10) [row];
    155: value = `THB_L2_TAG_MEM(2, 1, 11) [row];
    156: value = `THB_L2_TAG_MEM(2, 1, 12) [row];
    157: value = `THB_L2_TAG_MEM(2, 1, 13) [row];
    158: value = `THB_L2_TAG_MEM(2, 1, 14) [row];
    159: value = `THB_L2_TAG_MEM(2, 1, 15) [row];
    160: value = `THB_L2_TAG_MEM(2, 2, 0) [row];
    161: value = `THB_L2_TAG_MEM(2, 2, 1) [row];
    162: value = `THB_L2_TAG_MEM(2, 2, 2) [row];
    163: value = `THB_L2_TAG_MEM(2, 2, 3) [row];
    164: value = `THB_L2_TAG_MEM(2, 2, 4) [row];
    165: value = `THB_L2_TAG_MEM(2, 2, 5) [row];
    166: value = `THB_L2_TAG_MEM(2, 2, 6) [row];
    167: value = `THB_L2_TAG_MEM(2, 2, 7) [row];
    168: value = `THB_L2_TAG_MEM(2, 2, 8) [row];
    169: value = `THB_L2_TAG_MEM(2, 2, 9) [row];
    170: value = `THB_L2_TAG_MEM(2, 2, 10) [row];
    171: value = `THB_L2_TAG_MEM(2, 2, 11) [row];
    172: value = `THB_L2_TAG_MEM(2, 2, 12) [row];
    173: value = `THB_L2_TAG_MEM(2, 2, 13) [row];
    174: value = `THB_L2_TAG_MEM(2, 2, 14) [row];
    175: value = `THB_L2_TAG_MEM(2, 2, 15) [row];
    176: value = `THB_L2_TAG_MEM(2, 3, 0) [row];
    177: value = `THB_L2_TAG_MEM(2, 3, 1) [row];
    178: value = `THB_L2_TAG_MEM(2, 3, 2) [row];
    179: value = `THB_L2_TAG_MEM(2, 3, 3) [row];
    180: value = `THB_L2_TAG_MEM(2, 3, 4) [row];
    181: value = `THB_L2_TAG_MEM(2, 3, 5) [row];
    182: value = `THB_L2_TAG_MEM(2, 3, 6) [row];
    183: value = `THB_L2_TAG_MEM(2, 3, 7) [row];
    184: value = `THB_L2_TAG_MEM(2, 3, 8) [row];
    185: value = `THB_L2_TAG_MEM(2, 3, 9) [row];
    186: value = `THB_L2_TAG_MEM(2, 3, 10) [row];
    187: value = `THB_L2_TAG_MEM(2, 3, 11) [row];
    188: value = `THB_L2_TAG_MEM(2, 3, 12) [row];
    189: value = `THB_L2_TAG_MEM(2, 3, 13) [row];
    190: value = `THB_L2_TAG_MEM(2, 3, 14) [row];
    191: value = `THB_L2_TAG_MEM(2, 3, 15) [row];
    192: value = `THB_L2_TAG_MEM(3, 0, 0) [row];
    193: value = `THB_L2_TAG_MEM(3, 0, 1) [row];
    194: value = `THB_L2_TAG_MEM(3, 0, 2) [row];
    195: value = `THB_L2_TAG_MEM(3, 0, 3) [row];
    196: value = `THB_L2_TAG_MEM(3, 0, 4) [row];
    197: value = `THB_L2_TAG_MEM(3, 0, 5) [row];
    198: value = `THB_L2_TAG_MEM(3, 0, 6) [row];
    199: value = `THB_L2_TAG_MEM(3, 0, 7) [row];
    200: value = `THB_L2_TAG_MEM(3, 0, 8) [row];
    201: value = `THB_L2_TAG_MEM(3, 0, 9) [row];
    202: value = `THB_L2_TAG_MEM(3, 0, 10) [row];
    203: value = `THB_L2_TAG_MEM(3, 0, 11) [row];
    204: value = `THB_L2_TAG_MEM(3, 0, 12) [row];
    205: value = `THB_L2_TAG_MEM(3, 0, 13) [row];
    206: value = `THB_L2_TAG_MEM(3, 0, 14) [row];
    207: value = `THB_L2_TAG_MEM(3, 0, 15) [row];
    208: value = `THB_L2_TAG_MEM(3, 1, 0) [row];
    209: value = `THB_L2_TAG_MEM(3, 1, 1) [row];
    210: value = `THB_L2_TAG_MEM(3, 1, 2) [row];
    211: value = `THB_L2_TAG_MEM(3, 1, 3) [row];
    212: value = `THB_L2_TAG_MEM(3, 1, 4) [row];
    213: value = `THB_L2_TAG_MEM(3, 1, 5) [row];
    214: value = `THB_L2_TAG_MEM(3, 1, 6) [row];
    215: value = `THB_L2_TAG_MEM(3, 1, 7) [row];
    216: value = `THB_L2_TAG_MEM(3, 1, 8) [row];
    217: value = `THB_L2_TAG_MEM(3, 1, 9) [row];
    218: value = `THB_L2_TAG_MEM(3, 1, 10) [row];
    219: value = `THB_L2_TAG_MEM(3, 1, 11) [row];
    220: value = `THB_L2_TAG_MEM(3, 1, 12) [row];
    221: value = `THB_L2_TAG_MEM(3, 1, 13) [row];
    222: value = `THB_L2_TAG_MEM(3, 1, 14) [row];
    223: value = `THB_L2_TAG_MEM(3, 1, 15) [row];
    224: value = `THB_L2_TAG_MEM(3, 2, 0) [row];
    225: value = `THB_L2_TAG_MEM(3, 2, 1) [row];
    226: value = `THB_L2_TAG_MEM(3, 2, 2) [row];
    227: value = `THB_L2_TAG_MEM(3, 2, 3) [row];
    228: value = `THB_L2_TAG_MEM(3, 2, 4) [row];
    229: value = `THB_L2_TAG_MEM(3, 2, 5) [row];
    230: value = `THB_L2_TAG_MEM(3, 2, 6) [row];
    231: value = `THB_L2_TAG_MEM(3, 2, 7) [row];
    232: value = `THB_L2_TAG_MEM(3, 2, 8) [row];
    233: value = `THB_L2_TAG_MEM(3, 2, 9) [row];
    234: value = `THB_L2_TAG_MEM(3, 2, 10) [row];
    235: value = `THB_L2_TAG_MEM(3, 2, 11) [row];
    236: value = `THB_L2_TAG_MEM(3, 2, 12) [row];
    237: value = `THB_L2_TAG_MEM(3, 2, 13) [row];
    238: value = `THB_L2_TAG_MEM(3, 2, 14) [row];
    239: value = `THB_L2_TAG_MEM(3, 2, 15) [row];
    240: value = `THB_L2_TAG_MEM(3, 3, 0) [row];
    241: value = `THB_L2_TAG_MEM(3, 3, 1) [row];
    242: value = `THB_L2_TAG_MEM(3, 3, 2) [row];
    243: value = `THB_L2_TAG_MEM(3, 3, 3) [row];
    244: value = `THB_L2_TAG_MEM(3, 3, 4) [row];
    245: value = `THB_L2_TAG_MEM(3, 3, 5) [row];
    246: value = `THB_L2_TAG_MEM(3, 3, 6) [row];
    247: value = `THB_L2_TAG_MEM(3, 3, 7) [row];
    248: value = `THB_L2_TAG_MEM(3, 3, 8) [row];
    249: value = `THB_L2_TAG_MEM(3, 3, 9) [row];
    250: value = `THB_L2_TAG_MEM(3, 3, 10) [row];
    251: value = `THB_L2_TAG_MEM(3, 3, 11) [row];
    252: value = `THB_L2_TAG_MEM(3, 3, 12) [row];
    253: value = `THB_L2_TAG_MEM(3, 3, 13) [row];
    254: value = `THB_L2_TAG_MEM(3, 3, 14) [row];
    255: value = `THB_L2_TAG_MEM(3, 3, 15) [row];
    default: value = 'x;
  endcase
  return value;
endfunction

function automatic void l2_tag_poke(int slice, int bank, int way, int row,
                                    logic [L2_TAG_CODED_W-1:0] value);
  /*verilator no_inline_task*/
  case (slice * 64 + bank * 16 + way)
    0: `THB_L2_TAG_MEM(0, 0, 0) [row] = value;
    1: `THB_L2_TAG_MEM(0, 0, 1) [row] = value;
    2: `THB_L2_TAG_MEM(0, 0, 2) [row] = value;
    3: `THB_L2_TAG_MEM(0, 0, 3) [row] = value;
    4: `THB_L2_TAG_MEM(0, 0, 4) [row] = value;
    5: `THB_L2_TAG_MEM(0, 0, 5) [row] = value;
    6: `THB_L2_TAG_MEM(0, 0, 6) [row] = value;
    7: `THB_L2_TAG_MEM(0, 0, 7) [row] = value;
    8: `THB_L2_TAG_MEM(0, 0, 8) [row] = value;
    9: `THB_L2_TAG_MEM(0, 0, 9) [row] = value;
    10: `THB_L2_TAG_MEM(0, 0, 10) [row] = value;
    11: `THB_L2_TAG_MEM(0, 0, 11) [row] = value;
    12: `THB_L2_TAG_MEM(0, 0, 12) [row] = value;
    13: `THB_L2_TAG_MEM(0, 0, 13) [row] = value;
    14: `THB_L2_TAG_MEM(0, 0, 14) [row] = value;
    15: `THB_L2_TAG_MEM(0, 0, 15) [row] = value;
    16: `THB_L2_TAG_MEM(0, 1, 0) [row] = value;
    17: `THB_L2_TAG_MEM(0, 1, 1) [row] = value;
    18: `THB_L2_TAG_MEM(0, 1, 2) [row] = value;
    19: `THB_L2_TAG_MEM(0, 1, 3) [row] = value;
    20: `THB_L2_TAG_MEM(0, 1, 4) [row] = value;
    21: `THB_L2_TAG_MEM(0, 1, 5) [row] = value;
    22: `THB_L2_TAG_MEM(0, 1, 6) [row] = value;
    23: `THB_L2_TAG_MEM(0, 1, 7) [row] = value;
    24: `THB_L2_TAG_MEM(0, 1, 8) [row] = value;
    25: `THB_L2_TAG_MEM(0, 1, 9) [row] = value;
    26: `THB_L2_TAG_MEM(0, 1, 10) [row] = value;
    27: `THB_L2_TAG_MEM(0, 1, 11) [row] = value;
    28: `THB_L2_TAG_MEM(0, 1, 12) [row] = value;
    29: `THB_L2_TAG_MEM(0, 1, 13) [row] = value;
    30: `THB_L2_TAG_MEM(0, 1, 14) [row] = value;
    31: `THB_L2_TAG_MEM(0, 1, 15) [row] = value;
    32: `THB_L2_TAG_MEM(0, 2, 0) [row] = value;
    33: `THB_L2_TAG_MEM(0, 2, 1) [row] = value;
    34: `THB_L2_TAG_MEM(0, 2, 2) [row] = value;
    35: `THB_L2_TAG_MEM(0, 2, 3) [row] = value;
    36: `THB_L2_TAG_MEM(0, 2, 4) [row] = value;
    37: `THB_L2_TAG_MEM(0, 2, 5) [row] = value;
    38: `THB_L2_TAG_MEM(0, 2, 6) [row] = value;
    39: `THB_L2_TAG_MEM(0, 2, 7) [row] = value;
    40: `THB_L2_TAG_MEM(0, 2, 8) [row] = value;
    41: `THB_L2_TAG_MEM(0, 2, 9) [row] = value;
    42: `THB_L2_TAG_MEM(0, 2, 10) [row] = value;
    43: `THB_L2_TAG_MEM(0, 2, 11) [row] = value;
    44: `THB_L2_TAG_MEM(0, 2, 12) [row] = value;
    45: `THB_L2_TAG_MEM(0, 2, 13) [row] = value;
    46: `THB_L2_TAG_MEM(0, 2, 14) [row] = value;
    47: `THB_L2_TAG_MEM(0, 2, 15) [row] = value;
    48: `THB_L2_TAG_MEM(0, 3, 0) [row] = value;
    49: `THB_L2_TAG_MEM(0, 3, 1) [row] = value;
    50: `THB_L2_TAG_MEM(0, 3, 2) [row] = value;
    51: `THB_L2_TAG_MEM(0, 3, 3) [row] = value;
    52: `THB_L2_TAG_MEM(0, 3, 4) [row] = value;
    53: `THB_L2_TAG_MEM(0, 3, 5) [row] = value;
    54: `THB_L2_TAG_MEM(0, 3, 6) [row] = value;
    55: `THB_L2_TAG_MEM(0, 3, 7) [row] = value;
    56: `THB_L2_TAG_MEM(0, 3, 8) [row] = value;
    57: `THB_L2_TAG_MEM(0, 3, 9) [row] = value;
    58: `THB_L2_TAG_MEM(0, 3, 10) [row] = value;
    59: `THB_L2_TAG_MEM(0, 3, 11) [row] = value;
    60: `THB_L2_TAG_MEM(0, 3, 12) [row] = value;
    61: `THB_L2_TAG_MEM(0, 3, 13) [row] = value;
    62: `THB_L2_TAG_MEM(0, 3, 14) [row] = value;
    63: `THB_L2_TAG_MEM(0, 3, 15) [row] = value;
    64: `THB_L2_TAG_MEM(1, 0, 0) [row] = value;
    65: `THB_L2_TAG_MEM(1, 0, 1) [row] = value;
    66: `THB_L2_TAG_MEM(1, 0, 2) [row] = value;
    67: `THB_L2_TAG_MEM(1, 0, 3) [row] = value;
    68: `THB_L2_TAG_MEM(1, 0, 4) [row] = value;
    69: `THB_L2_TAG_MEM(1, 0, 5) [row] = value;
    70: `THB_L2_TAG_MEM(1, 0, 6) [row] = value;
    71: `THB_L2_TAG_MEM(1, 0, 7) [row] = value;
    72: `THB_L2_TAG_MEM(1, 0, 8) [row] = value;
    73: `THB_L2_TAG_MEM(1, 0, 9) [row] = value;
    74: `THB_L2_TAG_MEM(1, 0, 10) [row] = value;
    75: `THB_L2_TAG_MEM(1, 0, 11) [row] = value;
    76: `THB_L2_TAG_MEM(1, 0, 12) [row] = value;
    77: `THB_L2_TAG_MEM(1, 0, 13) [row] = value;
    78: `THB_L2_TAG_MEM(1, 0, 14) [row] = value;
    79: `THB_L2_TAG_MEM(1, 0, 15) [row] = value;
    80: `THB_L2_TAG_MEM(1, 1, 0) [row] = value;
    81: `THB_L2_TAG_MEM(1, 1, 1) [row] = value;
    82: `THB_L2_TAG_MEM(1, 1, 2) [row] = value;
    83: `THB_L2_TAG_MEM(1, 1, 3) [row] = value;
    84: `THB_L2_TAG_MEM(1, 1, 4) [row] = value;
    85: `THB_L2_TAG_MEM(1, 1, 5) [row] = value;
    86: `THB_L2_TAG_MEM(1, 1, 6) [row] = value;
    87: `THB_L2_TAG_MEM(1, 1, 7) [row] = value;
    88: `THB_L2_TAG_MEM(1, 1, 8) [row] = value;
    89: `THB_L2_TAG_MEM(1, 1, 9) [row] = value;
    90: `THB_L2_TAG_MEM(1, 1, 10) [row] = value;
    91: `THB_L2_TAG_MEM(1, 1, 11) [row] = value;
    92: `THB_L2_TAG_MEM(1, 1, 12) [row] = value;
    93: `THB_L2_TAG_MEM(1, 1, 13) [row] = value;
    94: `THB_L2_TAG_MEM(1, 1, 14) [row] = value;
    95: `THB_L2_TAG_MEM(1, 1, 15) [row] = value;
    96: `THB_L2_TAG_MEM(1, 2, 0) [row] = value;
    97: `THB_L2_TAG_MEM(1, 2, 1) [row] = value;
    98: `THB_L2_TAG_MEM(1, 2, 2) [row] = value;
    99: `THB_L2_TAG_MEM(1, 2, 3) [row] = value;
    100: `THB_L2_TAG_MEM(1, 2, 4) [row] = value;
    101: `THB_L2_TAG_MEM(1, 2, 5) [row] = value;
    102: `THB_L2_TAG_MEM(1, 2, 6) [row] = value;
    103: `THB_L2_TAG_MEM(1, 2, 7) [row] = value;
    104: `THB_L2_TAG_MEM(1, 2, 8) [row] = value;
    105: `THB_L2_TAG_MEM(1, 2, 9) [row] = value;
    106: `THB_L2_TAG_MEM(1, 2, 10) [row] = value;
    107: `THB_L2_TAG_MEM(1, 2, 11) [row] = value;
    108: `THB_L2_TAG_MEM(1, 2, 12) [row] = value;
    109: `THB_L2_TAG_MEM(1, 2, 13) [row] = value;
    110: `THB_L2_TAG_MEM(1, 2, 14) [row] = value;
    111: `THB_L2_TAG_MEM(1, 2, 15) [row] = value;
    112: `THB_L2_TAG_MEM(1, 3, 0) [row] = value;
    113: `THB_L2_TAG_MEM(1, 3, 1) [row] = value;
    114: `THB_L2_TAG_MEM(1, 3, 2) [row] = value;
    115: `THB_L2_TAG_MEM(1, 3, 3) [row] = value;
    116: `THB_L2_TAG_MEM(1, 3, 4) [row] = value;
    117: `THB_L2_TAG_MEM(1, 3, 5) [row] = value;
    118: `THB_L2_TAG_MEM(1, 3, 6) [row] = value;
    119: `THB_L2_TAG_MEM(1, 3, 7) [row] = value;
    120: `THB_L2_TAG_MEM(1, 3, 8) [row] = value;
    121: `THB_L2_TAG_MEM(1, 3, 9) [row] = value;
    122: `THB_L2_TAG_MEM(1, 3, 10) [row] = value;
    123: `THB_L2_TAG_MEM(1, 3, 11) [row] = value;
    124: `THB_L2_TAG_MEM(1, 3, 12) [row] = value;
    125: `THB_L2_TAG_MEM(1, 3, 13) [row] = value;
    126: `THB_L2_TAG_MEM(1, 3, 14) [row] = value;
    127: `THB_L2_TAG_MEM(1, 3, 15) [row] = value;
    128: `THB_L2_TAG_MEM(2, 0, 0) [row] = value;
    129: `THB_L2_TAG_MEM(2, 0, 1) [row] = value;
    130: `THB_L2_TAG_MEM(2, 0, 2) [row] = value;
    131: `THB_L2_TAG_MEM(2, 0, 3) [row] = value;
    132: `THB_L2_TAG_MEM(2, 0, 4) [row] = value;
    133: `THB_L2_TAG_MEM(2, 0, 5) [row] = value;
    134: `THB_L2_TAG_MEM(2, 0, 6) [row] = value;
    135: `THB_L2_TAG_MEM(2, 0, 7) [row] = value;
    136: `THB_L2_TAG_MEM(2, 0, 8) [row] = value;
    137: `THB_L2_TAG_MEM(2, 0, 9) [row] = value;
    138: `THB_L2_TAG_MEM(2, 0, 10) [row] = value;
    139: `THB_L2_TAG_MEM(2, 0, 11) [row] = value;
    140: `THB_L2_TAG_MEM(2, 0, 12) [row] = value;
    141: `THB_L2_TAG_MEM(2, 0, 13) [row] = value;
    142: `THB_L2_TAG_MEM(2, 0, 14) [row] = value;
    143: `THB_L2_TAG_MEM(2, 0, 15) [row] = value;
    144: `THB_L2_TAG_MEM(2, 1, 0) [row] = value;
    145: `THB_L2_TAG_MEM(2, 1, 1) [row] = value;
    146: `THB_L2_TAG_MEM(2, 1, 2) [row] = value;
    147: `THB_L2_TAG_MEM(2, 1, 3) [row] = value;
    148: `THB_L2_TAG_MEM(2, 1, 4) [row] = value;
    149: `THB_L2_TAG_MEM(2, 1, 5) [row] = value;
    150: `THB_L2_TAG_MEM(2, 1, 6) [row] = value;
    151: `THB_L2_TAG_MEM(2, 1, 7) [row] = value;
    152: `THB_L2_TAG_MEM(2, 1, 8) [row] = value;
    153: `THB_L2_TAG_MEM(2, 1, 9) [row] = value;
    154: `THB_L2_TAG_MEM(2, 1, 10) [row] = value;
    155: `THB_L2_TAG_MEM(2, 1, 11) [row] = value;
    156: `THB_L2_TAG_MEM(2, 1, 12) [row] = value;
    157: `THB_L2_TAG_MEM(2, 1, 13) [row] = value;
    158: `THB_L2_TAG_MEM(2, 1, 14) [row] = value;
    159: `THB_L2_TAG_MEM(2, 1, 15) [row] = value;
    160: `THB_L2_TAG_MEM(2, 2, 0) [row] = value;
    161: `THB_L2_TAG_MEM(2, 2, 1) [row] = value;
    162: `THB_L2_TAG_MEM(2, 2, 2) [row] = value;
    163: `THB_L2_TAG_MEM(2, 2, 3) [row] = value;
    164: `THB_L2_TAG_MEM(2, 2, 4) [row] = value;
    165: `THB_L2_TAG_MEM(2, 2, 5) [row] = value;
    166: `THB_L2_TAG_MEM(2, 2, 6) [row] = value;
    167: `THB_L2_TAG_MEM(2, 2, 7) [row] = value;
    168: `THB_L2_TAG_MEM(2, 2, 8) [row] = value;
    169: `THB_L2_TAG_MEM(2, 2, 9) [row] = value;
    170: `THB_L2_TAG_MEM(2, 2, 10) [row] = value;
    171: `THB_L2_TAG_MEM(2, 2, 11) [row] = value;
    172: `THB_L2_TAG_MEM(2, 2, 12) [row] = value;
    173: `THB_L2_TAG_MEM(2, 2, 13) [row] = value;
    174: `THB_L2_TAG_MEM(2, 2, 14) [row] = value;
    175: `THB_L2_TAG_MEM(2, 2, 15) [row] = value;
    176: `THB_L2_TAG_MEM(2, 3, 0) [row] = value;
    177: `THB_L2_TAG_MEM(2, 3, 1) [row] = value;
    178: `THB_L2_TAG_MEM(2, 3, 2) [row] = value;
    179: `THB_L2_TAG_MEM(2, 3, 3) [row] = value;
    180: `THB_L2_TAG_MEM(2, 3, 4) [row] = value;
    181: `THB_L2_TAG_MEM(2, 3, 5) [row] = value;
    182: `THB_L2_TAG_MEM(2, 3, 6) [row] = value;
    183: `THB_L2_TAG_MEM(2, 3, 7) [row] = value;
    184: `THB_L2_TAG_MEM(2, 3, 8) [row] = value;
    185: `THB_L2_TAG_MEM(2, 3, 9) [row] = value;
    186: `THB_L2_TAG_MEM(2, 3, 10) [row] = value;
    187: `THB_L2_TAG_MEM(2, 3, 11) [row] = value;
    188: `THB_L2_TAG_MEM(2, 3, 12) [row] = value;
    189: `THB_L2_TAG_MEM(2, 3, 13) [row] = value;
    190: `THB_L2_TAG_MEM(2, 3, 14) [row] = value;
    191: `THB_L2_TAG_MEM(2, 3, 15) [row] = value;
    192: `THB_L2_TAG_MEM(3, 0, 0) [row] = value;
    193: `THB_L2_TAG_MEM(3, 0, 1) [row] = value;
    194: `THB_L2_TAG_MEM(3, 0, 2) [row] = value;
    195: `THB_L2_TAG_MEM(3, 0, 3) [row] = value;
    196: `THB_L2_TAG_MEM(3, 0, 4) [row] = value;
    197: `THB_L2_TAG_MEM(3, 0, 5) [row] = value;
    198: `THB_L2_TAG_MEM(3, 0, 6) [row] = value;
    199: `THB_L2_TAG_MEM(3, 0, 7) [row] = value;
    200: `THB_L2_TAG_MEM(3, 0, 8) [row] = value;
    201: `THB_L2_TAG_MEM(3, 0, 9) [row] = value;
    202: `THB_L2_TAG_MEM(3, 0, 10) [row] = value;
    203: `THB_L2_TAG_MEM(3, 0, 11) [row] = value;
    204: `THB_L2_TAG_MEM(3, 0, 12) [row] = value;
    205: `THB_L2_TAG_MEM(3, 0, 13) [row] = value;
    206: `THB_L2_TAG_MEM(3, 0, 14) [row] = value;
    207: `THB_L2_TAG_MEM(3, 0, 15) [row] = value;
    208: `THB_L2_TAG_MEM(3, 1, 0) [row] = value;
    209: `THB_L2_TAG_MEM(3, 1, 1) [row] = value;
    210: `THB_L2_TAG_MEM(3, 1, 2) [row] = value;
    211: `THB_L2_TAG_MEM(3, 1, 3) [row] = value;
    212: `THB_L2_TAG_MEM(3, 1, 4) [row] = value;
    213: `THB_L2_TAG_MEM(3, 1, 5) [row] = value;
    214: `THB_L2_TAG_MEM(3, 1, 6) [row] = value;
    215: `THB_L2_TAG_MEM(3, 1, 7) [row] = value;
    216: `THB_L2_TAG_MEM(3, 1, 8) [row] = value;
    217: `THB_L2_TAG_MEM(3, 1, 9) [row] = value;
    218: `THB_L2_TAG_MEM(3, 1, 10) [row] = value;
    219: `THB_L2_TAG_MEM(3, 1, 11) [row] = value;
    220: `THB_L2_TAG_MEM(3, 1, 12) [row] = value;
    221: `THB_L2_TAG_MEM(3, 1, 13) [row] = value;
    222: `THB_L2_TAG_MEM(3, 1, 14) [row] = value;
    223: `THB_L2_TAG_MEM(3, 1, 15) [row] = value;
    224: `THB_L2_TAG_MEM(3, 2, 0) [row] = value;
    225: `THB_L2_TAG_MEM(3, 2, 1) [row] = value;
    226: `THB_L2_TAG_MEM(3, 2, 2) [row] = value;
    227: `THB_L2_TAG_MEM(3, 2, 3) [row] = value;
    228: `THB_L2_TAG_MEM(3, 2, 4) [row] = value;
    229: `THB_L2_TAG_MEM(3, 2, 5) [row] = value;
    230: `THB_L2_TAG_MEM(3, 2, 6) [row] = value;
    231: `THB_L2_TAG_MEM(3, 2, 7) [row] = value;
    232: `THB_L2_TAG_MEM(3, 2, 8) [row] = value;
    233: `THB_L2_TAG_MEM(3, 2, 9) [row] = value;
    234: `THB_L2_TAG_MEM(3, 2, 10) [row] = value;
    235: `THB_L2_TAG_MEM(3, 2, 11) [row] = value;
    236: `THB_L2_TAG_MEM(3, 2, 12) [row] = value;
    237: `THB_L2_TAG_MEM(3, 2, 13) [row] = value;
    238: `THB_L2_TAG_MEM(3, 2, 14) [row] = value;
    239: `THB_L2_TAG_MEM(3, 2, 15) [row] = value;
    240: `THB_L2_TAG_MEM(3, 3, 0) [row] = value;
    241: `THB_L2_TAG_MEM(3, 3, 1) [row] = value;
    242: `THB_L2_TAG_MEM(3, 3, 2) [row] = value;
    243: `THB_L2_TAG_MEM(3, 3, 3) [row] = value;
    244: `THB_L2_TAG_MEM(3, 3, 4) [row] = value;
    245: `THB_L2_TAG_MEM(3, 3, 5) [row] = value;
    246: `THB_L2_TAG_MEM(3, 3, 6) [row] = value;
    247: `THB_L2_TAG_MEM(3, 3, 7) [row] = value;
    248: `THB_L2_TAG_MEM(3, 3, 8) [row] = value;
    249: `THB_L2_TAG_MEM(3, 3, 9) [row] = value;
    250: `THB_L2_TAG_MEM(3, 3, 10) [row] = value;
    251: `THB_L2_TAG_MEM(3, 3, 11) [row] = value;
    252: `THB_L2_TAG_MEM(3, 3, 12) [row] = value;
    253: `THB_L2_TAG_MEM(3, 3, 13) [row] = value;
    254: `THB_L2_TAG_MEM(3, 3, 14) [row] = value;
    255: `THB_L2_TAG_MEM(3, 3, 15) [row] = value;
    default: ;
  endcase
endfunction

// =============================================================================
// L2 set words, one RAM of 512 words a slice
// =============================================================================

function automatic void l2_set_word_flip(int slice, int set, int position);
  /*verilator no_inline_task*/
  case (slice)
    0: `THB_L2_SET_WORD_MEM(0) [set][position] ^= 1'b1;
    1: `THB_L2_SET_WORD_MEM(1) [set][position] ^= 1'b1;
    2: `THB_L2_SET_WORD_MEM(2) [set][position] ^= 1'b1;
    3: `THB_L2_SET_WORD_MEM(3) [set][position] ^= 1'b1;
    default: ;
  endcase
endfunction

// =============================================================================
// L2 data banks, 4 slices by 4 banks by 8 words
// =============================================================================

function automatic logic [L2_WORD_W-1:0] l2_data_peek(int slice, int bank, int word, int row);
  /*verilator no_inline_task*/
  logic [L2_WORD_W-1:0] value;
  case (slice * 32 + bank * 8 + word)
    0: value = `THB_L2_DATA_MEM(0, 0, 0) [row];
    1: value = `THB_L2_DATA_MEM(0, 0, 1) [row];
    2: value = `THB_L2_DATA_MEM(0, 0, 2) [row];
    3: value = `THB_L2_DATA_MEM(0, 0, 3) [row];
    4: value = `THB_L2_DATA_MEM(0, 0, 4) [row];
    5: value = `THB_L2_DATA_MEM(0, 0, 5) [row];
    6: value = `THB_L2_DATA_MEM(0, 0, 6) [row];
    7: value = `THB_L2_DATA_MEM(0, 0, 7) [row];
    8: value = `THB_L2_DATA_MEM(0, 1, 0) [row];
    9: value = `THB_L2_DATA_MEM(0, 1, 1) [row];
    10: value = `THB_L2_DATA_MEM(0, 1, 2) [row];
    11: value = `THB_L2_DATA_MEM(0, 1, 3) [row];
    12: value = `THB_L2_DATA_MEM(0, 1, 4) [row];
    13: value = `THB_L2_DATA_MEM(0, 1, 5) [row];
    14: value = `THB_L2_DATA_MEM(0, 1, 6) [row];
    15: value = `THB_L2_DATA_MEM(0, 1, 7) [row];
    16: value = `THB_L2_DATA_MEM(0, 2, 0) [row];
    17: value = `THB_L2_DATA_MEM(0, 2, 1) [row];
    18: value = `THB_L2_DATA_MEM(0, 2, 2) [row];
    19: value = `THB_L2_DATA_MEM(0, 2, 3) [row];
    20: value = `THB_L2_DATA_MEM(0, 2, 4) [row];
    21: value = `THB_L2_DATA_MEM(0, 2, 5) [row];
    22: value = `THB_L2_DATA_MEM(0, 2, 6) [row];
    23: value = `THB_L2_DATA_MEM(0, 2, 7) [row];
    24: value = `THB_L2_DATA_MEM(0, 3, 0) [row];
    25: value = `THB_L2_DATA_MEM(0, 3, 1) [row];
    26: value = `THB_L2_DATA_MEM(0, 3, 2) [row];
    27: value = `THB_L2_DATA_MEM(0, 3, 3) [row];
    28: value = `THB_L2_DATA_MEM(0, 3, 4) [row];
    29: value = `THB_L2_DATA_MEM(0, 3, 5) [row];
    30: value = `THB_L2_DATA_MEM(0, 3, 6) [row];
    31: value = `THB_L2_DATA_MEM(0, 3, 7) [row];
    32: value = `THB_L2_DATA_MEM(1, 0, 0) [row];
    33: value = `THB_L2_DATA_MEM(1, 0, 1) [row];
    34: value = `THB_L2_DATA_MEM(1, 0, 2) [row];
    35: value = `THB_L2_DATA_MEM(1, 0, 3) [row];
    36: value = `THB_L2_DATA_MEM(1, 0, 4) [row];
    37: value = `THB_L2_DATA_MEM(1, 0, 5) [row];
    38: value = `THB_L2_DATA_MEM(1, 0, 6) [row];
    39: value = `THB_L2_DATA_MEM(1, 0, 7) [row];
    40: value = `THB_L2_DATA_MEM(1, 1, 0) [row];
    41: value = `THB_L2_DATA_MEM(1, 1, 1) [row];
    42: value = `THB_L2_DATA_MEM(1, 1, 2) [row];
    43: value = `THB_L2_DATA_MEM(1, 1, 3) [row];
    44: value = `THB_L2_DATA_MEM(1, 1, 4) [row];
    45: value = `THB_L2_DATA_MEM(1, 1, 5) [row];
    46: value = `THB_L2_DATA_MEM(1, 1, 6) [row];
    47: value = `THB_L2_DATA_MEM(1, 1, 7) [row];
    48: value = `THB_L2_DATA_MEM(1, 2, 0) [row];
    49: value = `THB_L2_DATA_MEM(1, 2, 1) [row];
    50: value = `THB_L2_DATA_MEM(1, 2, 2) [row];
    51: value = `THB_L2_DATA_MEM(1, 2, 3) [row];
    52: value = `THB_L2_DATA_MEM(1, 2, 4) [row];
    53: value = `THB_L2_DATA_MEM(1, 2, 5) [row];
    54: value = `THB_L2_DATA_MEM(1, 2, 6) [row];
    55: value = `THB_L2_DATA_MEM(1, 2, 7) [row];
    56: value = `THB_L2_DATA_MEM(1, 3, 0) [row];
    57: value = `THB_L2_DATA_MEM(1, 3, 1) [row];
    58: value = `THB_L2_DATA_MEM(1, 3, 2) [row];
    59: value = `THB_L2_DATA_MEM(1, 3, 3) [row];
    60: value = `THB_L2_DATA_MEM(1, 3, 4) [row];
    61: value = `THB_L2_DATA_MEM(1, 3, 5) [row];
    62: value = `THB_L2_DATA_MEM(1, 3, 6) [row];
    63: value = `THB_L2_DATA_MEM(1, 3, 7) [row];
    64: value = `THB_L2_DATA_MEM(2, 0, 0) [row];
    65: value = `THB_L2_DATA_MEM(2, 0, 1) [row];
    66: value = `THB_L2_DATA_MEM(2, 0, 2) [row];
    67: value = `THB_L2_DATA_MEM(2, 0, 3) [row];
    68: value = `THB_L2_DATA_MEM(2, 0, 4) [row];
    69: value = `THB_L2_DATA_MEM(2, 0, 5) [row];
    70: value = `THB_L2_DATA_MEM(2, 0, 6) [row];
    71: value = `THB_L2_DATA_MEM(2, 0, 7) [row];
    72: value = `THB_L2_DATA_MEM(2, 1, 0) [row];
    73: value = `THB_L2_DATA_MEM(2, 1, 1) [row];
    74: value = `THB_L2_DATA_MEM(2, 1, 2) [row];
    75: value = `THB_L2_DATA_MEM(2, 1, 3) [row];
    76: value = `THB_L2_DATA_MEM(2, 1, 4) [row];
    77: value = `THB_L2_DATA_MEM(2, 1, 5) [row];
    78: value = `THB_L2_DATA_MEM(2, 1, 6) [row];
    79: value = `THB_L2_DATA_MEM(2, 1, 7) [row];
    80: value = `THB_L2_DATA_MEM(2, 2, 0) [row];
    81: value = `THB_L2_DATA_MEM(2, 2, 1) [row];
    82: value = `THB_L2_DATA_MEM(2, 2, 2) [row];
    83: value = `THB_L2_DATA_MEM(2, 2, 3) [row];
    84: value = `THB_L2_DATA_MEM(2, 2, 4) [row];
    85: value = `THB_L2_DATA_MEM(2, 2, 5) [row];
    86: value = `THB_L2_DATA_MEM(2, 2, 6) [row];
    87: value = `THB_L2_DATA_MEM(2, 2, 7) [row];
    88: value = `THB_L2_DATA_MEM(2, 3, 0) [row];
    89: value = `THB_L2_DATA_MEM(2, 3, 1) [row];
    90: value = `THB_L2_DATA_MEM(2, 3, 2) [row];
    91: value = `THB_L2_DATA_MEM(2, 3, 3) [row];
    92: value = `THB_L2_DATA_MEM(2, 3, 4) [row];
    93: value = `THB_L2_DATA_MEM(2, 3, 5) [row];
    94: value = `THB_L2_DATA_MEM(2, 3, 6) [row];
    95: value = `THB_L2_DATA_MEM(2, 3, 7) [row];
    96: value = `THB_L2_DATA_MEM(3, 0, 0) [row];
    97: value = `THB_L2_DATA_MEM(3, 0, 1) [row];
    98: value = `THB_L2_DATA_MEM(3, 0, 2) [row];
    99: value = `THB_L2_DATA_MEM(3, 0, 3) [row];
    100: value = `THB_L2_DATA_MEM(3, 0, 4) [row];
    101: value = `THB_L2_DATA_MEM(3, 0, 5) [row];
    102: value = `THB_L2_DATA_MEM(3, 0, 6) [row];
    103: value = `THB_L2_DATA_MEM(3, 0, 7) [row];
    104: value = `THB_L2_DATA_MEM(3, 1, 0) [row];
    105: value = `THB_L2_DATA_MEM(3, 1, 1) [row];
    106: value = `THB_L2_DATA_MEM(3, 1, 2) [row];
    107: value = `THB_L2_DATA_MEM(3, 1, 3) [row];
    108: value = `THB_L2_DATA_MEM(3, 1, 4) [row];
    109: value = `THB_L2_DATA_MEM(3, 1, 5) [row];
    110: value = `THB_L2_DATA_MEM(3, 1, 6) [row];
    111: value = `THB_L2_DATA_MEM(3, 1, 7) [row];
    112: value = `THB_L2_DATA_MEM(3, 2, 0) [row];
    113: value = `THB_L2_DATA_MEM(3, 2, 1) [row];
    114: value = `THB_L2_DATA_MEM(3, 2, 2) [row];
    115: value = `THB_L2_DATA_MEM(3, 2, 3) [row];
    116: value = `THB_L2_DATA_MEM(3, 2, 4) [row];
    117: value = `THB_L2_DATA_MEM(3, 2, 5) [row];
    118: value = `THB_L2_DATA_MEM(3, 2, 6) [row];
    119: value = `THB_L2_DATA_MEM(3, 2, 7) [row];
    120: value = `THB_L2_DATA_MEM(3, 3, 0) [row];
    121: value = `THB_L2_DATA_MEM(3, 3, 1) [row];
    122: value = `THB_L2_DATA_MEM(3, 3, 2) [row];
    123: value = `THB_L2_DATA_MEM(3, 3, 3) [row];
    124: value = `THB_L2_DATA_MEM(3, 3, 4) [row];
    125: value = `THB_L2_DATA_MEM(3, 3, 5) [row];
    126: value = `THB_L2_DATA_MEM(3, 3, 6) [row];
    127: value = `THB_L2_DATA_MEM(3, 3, 7) [row];
    default: value = 'x;
  endcase
  return value;
endfunction

function automatic void l2_data_poke(int slice, int bank, int word, int row,
                                     logic [L2_WORD_W-1:0] value);
  /*verilator no_inline_task*/
  case (slice * 32 + bank * 8 + word)
    0: `THB_L2_DATA_MEM(0, 0, 0) [row] = value;
    1: `THB_L2_DATA_MEM(0, 0, 1) [row] = value;
    2: `THB_L2_DATA_MEM(0, 0, 2) [row] = value;
    3: `THB_L2_DATA_MEM(0, 0, 3) [row] = value;
    4: `THB_L2_DATA_MEM(0, 0, 4) [row] = value;
    5: `THB_L2_DATA_MEM(0, 0, 5) [row] = value;
    6: `THB_L2_DATA_MEM(0, 0, 6) [row] = value;
    7: `THB_L2_DATA_MEM(0, 0, 7) [row] = value;
    8: `THB_L2_DATA_MEM(0, 1, 0) [row] = value;
    9: `THB_L2_DATA_MEM(0, 1, 1) [row] = value;
    10: `THB_L2_DATA_MEM(0, 1, 2) [row] = value;
    11: `THB_L2_DATA_MEM(0, 1, 3) [row] = value;
    12: `THB_L2_DATA_MEM(0, 1, 4) [row] = value;
    13: `THB_L2_DATA_MEM(0, 1, 5) [row] = value;
    14: `THB_L2_DATA_MEM(0, 1, 6) [row] = value;
    15: `THB_L2_DATA_MEM(0, 1, 7) [row] = value;
    16: `THB_L2_DATA_MEM(0, 2, 0) [row] = value;
    17: `THB_L2_DATA_MEM(0, 2, 1) [row] = value;
    18: `THB_L2_DATA_MEM(0, 2, 2) [row] = value;
    19: `THB_L2_DATA_MEM(0, 2, 3) [row] = value;
    20: `THB_L2_DATA_MEM(0, 2, 4) [row] = value;
    21: `THB_L2_DATA_MEM(0, 2, 5) [row] = value;
    22: `THB_L2_DATA_MEM(0, 2, 6) [row] = value;
    23: `THB_L2_DATA_MEM(0, 2, 7) [row] = value;
    24: `THB_L2_DATA_MEM(0, 3, 0) [row] = value;
    25: `THB_L2_DATA_MEM(0, 3, 1) [row] = value;
    26: `THB_L2_DATA_MEM(0, 3, 2) [row] = value;
    27: `THB_L2_DATA_MEM(0, 3, 3) [row] = value;
    28: `THB_L2_DATA_MEM(0, 3, 4) [row] = value;
    29: `THB_L2_DATA_MEM(0, 3, 5) [row] = value;
    30: `THB_L2_DATA_MEM(0, 3, 6) [row] = value;
    31: `THB_L2_DATA_MEM(0, 3, 7) [row] = value;
    32: `THB_L2_DATA_MEM(1, 0, 0) [row] = value;
    33: `THB_L2_DATA_MEM(1, 0, 1) [row] = value;
    34: `THB_L2_DATA_MEM(1, 0, 2) [row] = value;
    35: `THB_L2_DATA_MEM(1, 0, 3) [row] = value;
    36: `THB_L2_DATA_MEM(1, 0, 4) [row] = value;
    37: `THB_L2_DATA_MEM(1, 0, 5) [row] = value;
    38: `THB_L2_DATA_MEM(1, 0, 6) [row] = value;
    39: `THB_L2_DATA_MEM(1, 0, 7) [row] = value;
    40: `THB_L2_DATA_MEM(1, 1, 0) [row] = value;
    41: `THB_L2_DATA_MEM(1, 1, 1) [row] = value;
    42: `THB_L2_DATA_MEM(1, 1, 2) [row] = value;
    43: `THB_L2_DATA_MEM(1, 1, 3) [row] = value;
    44: `THB_L2_DATA_MEM(1, 1, 4) [row] = value;
    45: `THB_L2_DATA_MEM(1, 1, 5) [row] = value;
    46: `THB_L2_DATA_MEM(1, 1, 6) [row] = value;
    47: `THB_L2_DATA_MEM(1, 1, 7) [row] = value;
    48: `THB_L2_DATA_MEM(1, 2, 0) [row] = value;
    49: `THB_L2_DATA_MEM(1, 2, 1) [row] = value;
    50: `THB_L2_DATA_MEM(1, 2, 2) [row] = value;
    51: `THB_L2_DATA_MEM(1, 2, 3) [row] = value;
    52: `THB_L2_DATA_MEM(1, 2, 4) [row] = value;
    53: `THB_L2_DATA_MEM(1, 2, 5) [row] = value;
    54: `THB_L2_DATA_MEM(1, 2, 6) [row] = value;
    55: `THB_L2_DATA_MEM(1, 2, 7) [row] = value;
    56: `THB_L2_DATA_MEM(1, 3, 0) [row] = value;
    57: `THB_L2_DATA_MEM(1, 3, 1) [row] = value;
    58: `THB_L2_DATA_MEM(1, 3, 2) [row] = value;
    59: `THB_L2_DATA_MEM(1, 3, 3) [row] = value;
    60: `THB_L2_DATA_MEM(1, 3, 4) [row] = value;
    61: `THB_L2_DATA_MEM(1, 3, 5) [row] = value;
    62: `THB_L2_DATA_MEM(1, 3, 6) [row] = value;
    63: `THB_L2_DATA_MEM(1, 3, 7) [row] = value;
    64: `THB_L2_DATA_MEM(2, 0, 0) [row] = value;
    65: `THB_L2_DATA_MEM(2, 0, 1) [row] = value;
    66: `THB_L2_DATA_MEM(2, 0, 2) [row] = value;
    67: `THB_L2_DATA_MEM(2, 0, 3) [row] = value;
    68: `THB_L2_DATA_MEM(2, 0, 4) [row] = value;
    69: `THB_L2_DATA_MEM(2, 0, 5) [row] = value;
    70: `THB_L2_DATA_MEM(2, 0, 6) [row] = value;
    71: `THB_L2_DATA_MEM(2, 0, 7) [row] = value;
    72: `THB_L2_DATA_MEM(2, 1, 0) [row] = value;
    73: `THB_L2_DATA_MEM(2, 1, 1) [row] = value;
    74: `THB_L2_DATA_MEM(2, 1, 2) [row] = value;
    75: `THB_L2_DATA_MEM(2, 1, 3) [row] = value;
    76: `THB_L2_DATA_MEM(2, 1, 4) [row] = value;
    77: `THB_L2_DATA_MEM(2, 1, 5) [row] = value;
    78: `THB_L2_DATA_MEM(2, 1, 6) [row] = value;
    79: `THB_L2_DATA_MEM(2, 1, 7) [row] = value;
    80: `THB_L2_DATA_MEM(2, 2, 0) [row] = value;
    81: `THB_L2_DATA_MEM(2, 2, 1) [row] = value;
    82: `THB_L2_DATA_MEM(2, 2, 2) [row] = value;
    83: `THB_L2_DATA_MEM(2, 2, 3) [row] = value;
    84: `THB_L2_DATA_MEM(2, 2, 4) [row] = value;
    85: `THB_L2_DATA_MEM(2, 2, 5) [row] = value;
    86: `THB_L2_DATA_MEM(2, 2, 6) [row] = value;
    87: `THB_L2_DATA_MEM(2, 2, 7) [row] = value;
    88: `THB_L2_DATA_MEM(2, 3, 0) [row] = value;
    89: `THB_L2_DATA_MEM(2, 3, 1) [row] = value;
    90: `THB_L2_DATA_MEM(2, 3, 2) [row] = value;
    91: `THB_L2_DATA_MEM(2, 3, 3) [row] = value;
    92: `THB_L2_DATA_MEM(2, 3, 4) [row] = value;
    93: `THB_L2_DATA_MEM(2, 3, 5) [row] = value;
    94: `THB_L2_DATA_MEM(2, 3, 6) [row] = value;
    95: `THB_L2_DATA_MEM(2, 3, 7) [row] = value;
    96: `THB_L2_DATA_MEM(3, 0, 0) [row] = value;
    97: `THB_L2_DATA_MEM(3, 0, 1) [row] = value;
    98: `THB_L2_DATA_MEM(3, 0, 2) [row] = value;
    99: `THB_L2_DATA_MEM(3, 0, 3) [row] = value;
    100: `THB_L2_DATA_MEM(3, 0, 4) [row] = value;
    101: `THB_L2_DATA_MEM(3, 0, 5) [row] = value;
    102: `THB_L2_DATA_MEM(3, 0, 6) [row] = value;
    103: `THB_L2_DATA_MEM(3, 0, 7) [row] = value;
    104: `THB_L2_DATA_MEM(3, 1, 0) [row] = value;
    105: `THB_L2_DATA_MEM(3, 1, 1) [row] = value;
    106: `THB_L2_DATA_MEM(3, 1, 2) [row] = value;
    107: `THB_L2_DATA_MEM(3, 1, 3) [row] = value;
    108: `THB_L2_DATA_MEM(3, 1, 4) [row] = value;
    109: `THB_L2_DATA_MEM(3, 1, 5) [row] = value;
    110: `THB_L2_DATA_MEM(3, 1, 6) [row] = value;
    111: `THB_L2_DATA_MEM(3, 1, 7) [row] = value;
    112: `THB_L2_DATA_MEM(3, 2, 0) [row] = value;
    113: `THB_L2_DATA_MEM(3, 2, 1) [row] = value;
    114: `THB_L2_DATA_MEM(3, 2, 2) [row] = value;
    115: `THB_L2_DATA_MEM(3, 2, 3) [row] = value;
    116: `THB_L2_DATA_MEM(3, 2, 4) [row] = value;
    117: `THB_L2_DATA_MEM(3, 2, 5) [row] = value;
    118: `THB_L2_DATA_MEM(3, 2, 6) [row] = value;
    119: `THB_L2_DATA_MEM(3, 2, 7) [row] = value;
    120: `THB_L2_DATA_MEM(3, 3, 0) [row] = value;
    121: `THB_L2_DATA_MEM(3, 3, 1) [row] = value;
    122: `THB_L2_DATA_MEM(3, 3, 2) [row] = value;
    123: `THB_L2_DATA_MEM(3, 3, 3) [row] = value;
    124: `THB_L2_DATA_MEM(3, 3, 4) [row] = value;
    125: `THB_L2_DATA_MEM(3, 3, 5) [row] = value;
    126: `THB_L2_DATA_MEM(3, 3, 6) [row] = value;
    127: `THB_L2_DATA_MEM(3, 3, 7) [row] = value;
    default: ;
  endcase
endfunction

// =============================================================================
// L1 arrays, 8 clusters by 8 ways
// =============================================================================

function automatic logic [L1_TAG_W-1:0] l1_tag_peek(int c, int way, int set);
  /*verilator no_inline_task*/
  logic [L1_TAG_W-1:0] value;
  case (c * 8 + way)
    0: value = `THB_L1_TAG_MEM(0, 0) [set];
    1: value = `THB_L1_TAG_MEM(0, 1) [set];
    2: value = `THB_L1_TAG_MEM(0, 2) [set];
    3: value = `THB_L1_TAG_MEM(0, 3) [set];
    4: value = `THB_L1_TAG_MEM(0, 4) [set];
    5: value = `THB_L1_TAG_MEM(0, 5) [set];
    6: value = `THB_L1_TAG_MEM(0, 6) [set];
    7: value = `THB_L1_TAG_MEM(0, 7) [set];
    8: value = `THB_L1_TAG_MEM(1, 0) [set];
    9: value = `THB_L1_TAG_MEM(1, 1) [set];
    10: value = `THB_L1_TAG_MEM(1, 2) [set];
    11: value = `THB_L1_TAG_MEM(1, 3) [set];
    12: value = `THB_L1_TAG_MEM(1, 4) [set];
    13: value = `THB_L1_TAG_MEM(1, 5) [set];
    14: value = `THB_L1_TAG_MEM(1, 6) [set];
    15: value = `THB_L1_TAG_MEM(1, 7) [set];
    16: value = `THB_L1_TAG_MEM(2, 0) [set];
    17: value = `THB_L1_TAG_MEM(2, 1) [set];
    18: value = `THB_L1_TAG_MEM(2, 2) [set];
    19: value = `THB_L1_TAG_MEM(2, 3) [set];
    20: value = `THB_L1_TAG_MEM(2, 4) [set];
    21: value = `THB_L1_TAG_MEM(2, 5) [set];
    22: value = `THB_L1_TAG_MEM(2, 6) [set];
    23: value = `THB_L1_TAG_MEM(2, 7) [set];
    24: value = `THB_L1_TAG_MEM(3, 0) [set];
    25: value = `THB_L1_TAG_MEM(3, 1) [set];
    26: value = `THB_L1_TAG_MEM(3, 2) [set];
    27: value = `THB_L1_TAG_MEM(3, 3) [set];
    28: value = `THB_L1_TAG_MEM(3, 4) [set];
    29: value = `THB_L1_TAG_MEM(3, 5) [set];
    30: value = `THB_L1_TAG_MEM(3, 6) [set];
    31: value = `THB_L1_TAG_MEM(3, 7) [set];
    32: value = `THB_L1_TAG_MEM(4, 0) [set];
    33: value = `THB_L1_TAG_MEM(4, 1) [set];
    34: value = `THB_L1_TAG_MEM(4, 2) [set];
    35: value = `THB_L1_TAG_MEM(4, 3) [set];
    36: value = `THB_L1_TAG_MEM(4, 4) [set];
    37: value = `THB_L1_TAG_MEM(4, 5) [set];
    38: value = `THB_L1_TAG_MEM(4, 6) [set];
    39: value = `THB_L1_TAG_MEM(4, 7) [set];
    40: value = `THB_L1_TAG_MEM(5, 0) [set];
    41: value = `THB_L1_TAG_MEM(5, 1) [set];
    42: value = `THB_L1_TAG_MEM(5, 2) [set];
    43: value = `THB_L1_TAG_MEM(5, 3) [set];
    44: value = `THB_L1_TAG_MEM(5, 4) [set];
    45: value = `THB_L1_TAG_MEM(5, 5) [set];
    46: value = `THB_L1_TAG_MEM(5, 6) [set];
    47: value = `THB_L1_TAG_MEM(5, 7) [set];
    48: value = `THB_L1_TAG_MEM(6, 0) [set];
    49: value = `THB_L1_TAG_MEM(6, 1) [set];
    50: value = `THB_L1_TAG_MEM(6, 2) [set];
    51: value = `THB_L1_TAG_MEM(6, 3) [set];
    52: value = `THB_L1_TAG_MEM(6, 4) [set];
    53: value = `THB_L1_TAG_MEM(6, 5) [set];
    54: value = `THB_L1_TAG_MEM(6, 6) [set];
    55: value = `THB_L1_TAG_MEM(6, 7) [set];
    56: value = `THB_L1_TAG_MEM(7, 0) [set];
    57: value = `THB_L1_TAG_MEM(7, 1) [set];
    58: value = `THB_L1_TAG_MEM(7, 2) [set];
    59: value = `THB_L1_TAG_MEM(7, 3) [set];
    60: value = `THB_L1_TAG_MEM(7, 4) [set];
    61: value = `THB_L1_TAG_MEM(7, 5) [set];
    62: value = `THB_L1_TAG_MEM(7, 6) [set];
    63: value = `THB_L1_TAG_MEM(7, 7) [set];
    default: value = 'x;
  endcase
  return value;
endfunction

function automatic bit l1_valid(int c, int way, int set);
  /*verilator no_inline_task*/
  bit value;
  case (c)
    0: value = `THB_L1_VALID(0) [set][way];
    1: value = `THB_L1_VALID(1) [set][way];
    2: value = `THB_L1_VALID(2) [set][way];
    3: value = `THB_L1_VALID(3) [set][way];
    4: value = `THB_L1_VALID(4) [set][way];
    5: value = `THB_L1_VALID(5) [set][way];
    6: value = `THB_L1_VALID(6) [set][way];
    7: value = `THB_L1_VALID(7) [set][way];
    default: value = 1'b0;
  endcase
  return value;
endfunction

function automatic void l1_tag_flip(int c, int way, int set, int position);
  /*verilator no_inline_task*/
  case (c * 8 + way)
    0: `THB_L1_TAG_MEM(0, 0) [set][position] ^= 1'b1;
    1: `THB_L1_TAG_MEM(0, 1) [set][position] ^= 1'b1;
    2: `THB_L1_TAG_MEM(0, 2) [set][position] ^= 1'b1;
    3: `THB_L1_TAG_MEM(0, 3) [set][position] ^= 1'b1;
    4: `THB_L1_TAG_MEM(0, 4) [set][position] ^= 1'b1;
    5: `THB_L1_TAG_MEM(0, 5) [set][position] ^= 1'b1;
    6: `THB_L1_TAG_MEM(0, 6) [set][position] ^= 1'b1;
    7: `THB_L1_TAG_MEM(0, 7) [set][position] ^= 1'b1;
    8: `THB_L1_TAG_MEM(1, 0) [set][position] ^= 1'b1;
    9: `THB_L1_TAG_MEM(1, 1) [set][position] ^= 1'b1;
    10: `THB_L1_TAG_MEM(1, 2) [set][position] ^= 1'b1;
    11: `THB_L1_TAG_MEM(1, 3) [set][position] ^= 1'b1;
    12: `THB_L1_TAG_MEM(1, 4) [set][position] ^= 1'b1;
    13: `THB_L1_TAG_MEM(1, 5) [set][position] ^= 1'b1;
    14: `THB_L1_TAG_MEM(1, 6) [set][position] ^= 1'b1;
    15: `THB_L1_TAG_MEM(1, 7) [set][position] ^= 1'b1;
    16: `THB_L1_TAG_MEM(2, 0) [set][position] ^= 1'b1;
    17: `THB_L1_TAG_MEM(2, 1) [set][position] ^= 1'b1;
    18: `THB_L1_TAG_MEM(2, 2) [set][position] ^= 1'b1;
    19: `THB_L1_TAG_MEM(2, 3) [set][position] ^= 1'b1;
    20: `THB_L1_TAG_MEM(2, 4) [set][position] ^= 1'b1;
    21: `THB_L1_TAG_MEM(2, 5) [set][position] ^= 1'b1;
    22: `THB_L1_TAG_MEM(2, 6) [set][position] ^= 1'b1;
    23: `THB_L1_TAG_MEM(2, 7) [set][position] ^= 1'b1;
    24: `THB_L1_TAG_MEM(3, 0) [set][position] ^= 1'b1;
    25: `THB_L1_TAG_MEM(3, 1) [set][position] ^= 1'b1;
    26: `THB_L1_TAG_MEM(3, 2) [set][position] ^= 1'b1;
    27: `THB_L1_TAG_MEM(3, 3) [set][position] ^= 1'b1;
    28: `THB_L1_TAG_MEM(3, 4) [set][position] ^= 1'b1;
    29: `THB_L1_TAG_MEM(3, 5) [set][position] ^= 1'b1;
    30: `THB_L1_TAG_MEM(3, 6) [set][position] ^= 1'b1;
    31: `THB_L1_TAG_MEM(3, 7) [set][position] ^= 1'b1;
    32: `THB_L1_TAG_MEM(4, 0) [set][position] ^= 1'b1;
    33: `THB_L1_TAG_MEM(4, 1) [set][position] ^= 1'b1;
    34: `THB_L1_TAG_MEM(4, 2) [set][position] ^= 1'b1;
    35: `THB_L1_TAG_MEM(4, 3) [set][position] ^= 1'b1;
    36: `THB_L1_TAG_MEM(4, 4) [set][position] ^= 1'b1;
    37: `THB_L1_TAG_MEM(4, 5) [set][position] ^= 1'b1;
    38: `THB_L1_TAG_MEM(4, 6) [set][position] ^= 1'b1;
    39: `THB_L1_TAG_MEM(4, 7) [set][position] ^= 1'b1;
    40: `THB_L1_TAG_MEM(5, 0) [set][position] ^= 1'b1;
    41: `THB_L1_TAG_MEM(5, 1) [set][position] ^= 1'b1;
    42: `THB_L1_TAG_MEM(5, 2) [set][position] ^= 1'b1;
    43: `THB_L1_TAG_MEM(5, 3) [set][position] ^= 1'b1;
    44: `THB_L1_TAG_MEM(5, 4) [set][position] ^= 1'b1;
    45: `THB_L1_TAG_MEM(5, 5) [set][position] ^= 1'b1;
    46: `THB_L1_TAG_MEM(5, 6) [set][position] ^= 1'b1;
    47: `THB_L1_TAG_MEM(5, 7) [set][position] ^= 1'b1;
    48: `THB_L1_TAG_MEM(6, 0) [set][position] ^= 1'b1;
    49: `THB_L1_TAG_MEM(6, 1) [set][position] ^= 1'b1;
    50: `THB_L1_TAG_MEM(6, 2) [set][position] ^= 1'b1;
    51: `THB_L1_TAG_MEM(6, 3) [set][position] ^= 1'b1;
    52: `THB_L1_TAG_MEM(6, 4) [set][position] ^= 1'b1;
    53: `THB_L1_TAG_MEM(6, 5) [set][position] ^= 1'b1;
    54: `THB_L1_TAG_MEM(6, 6) [set][position] ^= 1'b1;
    55: `THB_L1_TAG_MEM(6, 7) [set][position] ^= 1'b1;
    56: `THB_L1_TAG_MEM(7, 0) [set][position] ^= 1'b1;
    57: `THB_L1_TAG_MEM(7, 1) [set][position] ^= 1'b1;
    58: `THB_L1_TAG_MEM(7, 2) [set][position] ^= 1'b1;
    59: `THB_L1_TAG_MEM(7, 3) [set][position] ^= 1'b1;
    60: `THB_L1_TAG_MEM(7, 4) [set][position] ^= 1'b1;
    61: `THB_L1_TAG_MEM(7, 5) [set][position] ^= 1'b1;
    62: `THB_L1_TAG_MEM(7, 6) [set][position] ^= 1'b1;
    63: `THB_L1_TAG_MEM(7, 7) [set][position] ^= 1'b1;
    default: ;
  endcase
endfunction

function automatic void l1_data_flip(int c, int way, int row, int position);
  /*verilator no_inline_task*/
  case (c * 8 + way)
    0: `THB_L1_DATA_MEM(0, 0) [row][position] ^= 1'b1;
    1: `THB_L1_DATA_MEM(0, 1) [row][position] ^= 1'b1;
    2: `THB_L1_DATA_MEM(0, 2) [row][position] ^= 1'b1;
    3: `THB_L1_DATA_MEM(0, 3) [row][position] ^= 1'b1;
    4: `THB_L1_DATA_MEM(0, 4) [row][position] ^= 1'b1;
    5: `THB_L1_DATA_MEM(0, 5) [row][position] ^= 1'b1;
    6: `THB_L1_DATA_MEM(0, 6) [row][position] ^= 1'b1;
    7: `THB_L1_DATA_MEM(0, 7) [row][position] ^= 1'b1;
    8: `THB_L1_DATA_MEM(1, 0) [row][position] ^= 1'b1;
    9: `THB_L1_DATA_MEM(1, 1) [row][position] ^= 1'b1;
    10: `THB_L1_DATA_MEM(1, 2) [row][position] ^= 1'b1;
    11: `THB_L1_DATA_MEM(1, 3) [row][position] ^= 1'b1;
    12: `THB_L1_DATA_MEM(1, 4) [row][position] ^= 1'b1;
    13: `THB_L1_DATA_MEM(1, 5) [row][position] ^= 1'b1;
    14: `THB_L1_DATA_MEM(1, 6) [row][position] ^= 1'b1;
    15: `THB_L1_DATA_MEM(1, 7) [row][position] ^= 1'b1;
    16: `THB_L1_DATA_MEM(2, 0) [row][position] ^= 1'b1;
    17: `THB_L1_DATA_MEM(2, 1) [row][position] ^= 1'b1;
    18: `THB_L1_DATA_MEM(2, 2) [row][position] ^= 1'b1;
    19: `THB_L1_DATA_MEM(2, 3) [row][position] ^= 1'b1;
    20: `THB_L1_DATA_MEM(2, 4) [row][position] ^= 1'b1;
    21: `THB_L1_DATA_MEM(2, 5) [row][position] ^= 1'b1;
    22: `THB_L1_DATA_MEM(2, 6) [row][position] ^= 1'b1;
    23: `THB_L1_DATA_MEM(2, 7) [row][position] ^= 1'b1;
    24: `THB_L1_DATA_MEM(3, 0) [row][position] ^= 1'b1;
    25: `THB_L1_DATA_MEM(3, 1) [row][position] ^= 1'b1;
    26: `THB_L1_DATA_MEM(3, 2) [row][position] ^= 1'b1;
    27: `THB_L1_DATA_MEM(3, 3) [row][position] ^= 1'b1;
    28: `THB_L1_DATA_MEM(3, 4) [row][position] ^= 1'b1;
    29: `THB_L1_DATA_MEM(3, 5) [row][position] ^= 1'b1;
    30: `THB_L1_DATA_MEM(3, 6) [row][position] ^= 1'b1;
    31: `THB_L1_DATA_MEM(3, 7) [row][position] ^= 1'b1;
    32: `THB_L1_DATA_MEM(4, 0) [row][position] ^= 1'b1;
    33: `THB_L1_DATA_MEM(4, 1) [row][position] ^= 1'b1;
    34: `THB_L1_DATA_MEM(4, 2) [row][position] ^= 1'b1;
    35: `THB_L1_DATA_MEM(4, 3) [row][position] ^= 1'b1;
    36: `THB_L1_DATA_MEM(4, 4) [row][position] ^= 1'b1;
    37: `THB_L1_DATA_MEM(4, 5) [row][position] ^= 1'b1;
    38: `THB_L1_DATA_MEM(4, 6) [row][position] ^= 1'b1;
    39: `THB_L1_DATA_MEM(4, 7) [row][position] ^= 1'b1;
    40: `THB_L1_DATA_MEM(5, 0) [row][position] ^= 1'b1;
    41: `THB_L1_DATA_MEM(5, 1) [row][position] ^= 1'b1;
    42: `THB_L1_DATA_MEM(5, 2) [row][position] ^= 1'b1;
    43: `THB_L1_DATA_MEM(5, 3) [row][position] ^= 1'b1;
    44: `THB_L1_DATA_MEM(5, 4) [row][position] ^= 1'b1;
    45: `THB_L1_DATA_MEM(5, 5) [row][position] ^= 1'b1;
    46: `THB_L1_DATA_MEM(5, 6) [row][position] ^= 1'b1;
    47: `THB_L1_DATA_MEM(5, 7) [row][position] ^= 1'b1;
    48: `THB_L1_DATA_MEM(6, 0) [row][position] ^= 1'b1;
    49: `THB_L1_DATA_MEM(6, 1) [row][position] ^= 1'b1;
    50: `THB_L1_DATA_MEM(6, 2) [row][position] ^= 1'b1;
    51: `THB_L1_DATA_MEM(6, 3) [row][position] ^= 1'b1;
    52: `THB_L1_DATA_MEM(6, 4) [row][position] ^= 1'b1;
    53: `THB_L1_DATA_MEM(6, 5) [row][position] ^= 1'b1;
    54: `THB_L1_DATA_MEM(6, 6) [row][position] ^= 1'b1;
    55: `THB_L1_DATA_MEM(6, 7) [row][position] ^= 1'b1;
    56: `THB_L1_DATA_MEM(7, 0) [row][position] ^= 1'b1;
    57: `THB_L1_DATA_MEM(7, 1) [row][position] ^= 1'b1;
    58: `THB_L1_DATA_MEM(7, 2) [row][position] ^= 1'b1;
    59: `THB_L1_DATA_MEM(7, 3) [row][position] ^= 1'b1;
    60: `THB_L1_DATA_MEM(7, 4) [row][position] ^= 1'b1;
    61: `THB_L1_DATA_MEM(7, 5) [row][position] ^= 1'b1;
    62: `THB_L1_DATA_MEM(7, 6) [row][position] ^= 1'b1;
    63: `THB_L1_DATA_MEM(7, 7) [row][position] ^= 1'b1;
    default: ;
  endcase
endfunction

// =============================================================================
// Metadata cache, 4 slices by 4 ways and 8 data words
// =============================================================================

function automatic logic [META_TAG_W-1:0] meta_tag_peek(int slice, int way, int set);
  /*verilator no_inline_task*/
  logic [META_TAG_W-1:0] value;
  case (slice * 4 + way)
    0: value = `THB_META_TAG_MEM(0, 0) [set];
    1: value = `THB_META_TAG_MEM(0, 1) [set];
    2: value = `THB_META_TAG_MEM(0, 2) [set];
    3: value = `THB_META_TAG_MEM(0, 3) [set];
    4: value = `THB_META_TAG_MEM(1, 0) [set];
    5: value = `THB_META_TAG_MEM(1, 1) [set];
    6: value = `THB_META_TAG_MEM(1, 2) [set];
    7: value = `THB_META_TAG_MEM(1, 3) [set];
    8: value = `THB_META_TAG_MEM(2, 0) [set];
    9: value = `THB_META_TAG_MEM(2, 1) [set];
    10: value = `THB_META_TAG_MEM(2, 2) [set];
    11: value = `THB_META_TAG_MEM(2, 3) [set];
    12: value = `THB_META_TAG_MEM(3, 0) [set];
    13: value = `THB_META_TAG_MEM(3, 1) [set];
    14: value = `THB_META_TAG_MEM(3, 2) [set];
    15: value = `THB_META_TAG_MEM(3, 3) [set];
    default: value = 'x;
  endcase
  return value;
endfunction

function automatic void meta_tag_flip(int slice, int way, int set, int position);
  /*verilator no_inline_task*/
  case (slice * 4 + way)
    0: `THB_META_TAG_MEM(0, 0) [set][position] ^= 1'b1;
    1: `THB_META_TAG_MEM(0, 1) [set][position] ^= 1'b1;
    2: `THB_META_TAG_MEM(0, 2) [set][position] ^= 1'b1;
    3: `THB_META_TAG_MEM(0, 3) [set][position] ^= 1'b1;
    4: `THB_META_TAG_MEM(1, 0) [set][position] ^= 1'b1;
    5: `THB_META_TAG_MEM(1, 1) [set][position] ^= 1'b1;
    6: `THB_META_TAG_MEM(1, 2) [set][position] ^= 1'b1;
    7: `THB_META_TAG_MEM(1, 3) [set][position] ^= 1'b1;
    8: `THB_META_TAG_MEM(2, 0) [set][position] ^= 1'b1;
    9: `THB_META_TAG_MEM(2, 1) [set][position] ^= 1'b1;
    10: `THB_META_TAG_MEM(2, 2) [set][position] ^= 1'b1;
    11: `THB_META_TAG_MEM(2, 3) [set][position] ^= 1'b1;
    12: `THB_META_TAG_MEM(3, 0) [set][position] ^= 1'b1;
    13: `THB_META_TAG_MEM(3, 1) [set][position] ^= 1'b1;
    14: `THB_META_TAG_MEM(3, 2) [set][position] ^= 1'b1;
    15: `THB_META_TAG_MEM(3, 3) [set][position] ^= 1'b1;
    default: ;
  endcase
endfunction

function automatic void meta_data_flip(int slice, int word, int row, int position);
  /*verilator no_inline_task*/
  case (slice * 8 + word)
    0: `THB_META_DATA_MEM(0, 0) [row][position] ^= 1'b1;
    1: `THB_META_DATA_MEM(0, 1) [row][position] ^= 1'b1;
    2: `THB_META_DATA_MEM(0, 2) [row][position] ^= 1'b1;
    3: `THB_META_DATA_MEM(0, 3) [row][position] ^= 1'b1;
    4: `THB_META_DATA_MEM(0, 4) [row][position] ^= 1'b1;
    5: `THB_META_DATA_MEM(0, 5) [row][position] ^= 1'b1;
    6: `THB_META_DATA_MEM(0, 6) [row][position] ^= 1'b1;
    7: `THB_META_DATA_MEM(0, 7) [row][position] ^= 1'b1;
    8: `THB_META_DATA_MEM(1, 0) [row][position] ^= 1'b1;
    9: `THB_META_DATA_MEM(1, 1) [row][position] ^= 1'b1;
    10: `THB_META_DATA_MEM(1, 2) [row][position] ^= 1'b1;
    11: `THB_META_DATA_MEM(1, 3) [row][position] ^= 1'b1;
    12: `THB_META_DATA_MEM(1, 4) [row][position] ^= 1'b1;
    13: `THB_META_DATA_MEM(1, 5) [row][position] ^= 1'b1;
    14: `THB_META_DATA_MEM(1, 6) [row][position] ^= 1'b1;
    15: `THB_META_DATA_MEM(1, 7) [row][position] ^= 1'b1;
    16: `THB_META_DATA_MEM(2, 0) [row][position] ^= 1'b1;
    17: `THB_META_DATA_MEM(2, 1) [row][position] ^= 1'b1;
    18: `THB_META_DATA_MEM(2, 2) [row][position] ^= 1'b1;
    19: `THB_META_DATA_MEM(2, 3) [row][position] ^= 1'b1;
    20: `THB_META_DATA_MEM(2, 4) [row][position] ^= 1'b1;
    21: `THB_META_DATA_MEM(2, 5) [row][position] ^= 1'b1;
    22: `THB_META_DATA_MEM(2, 6) [row][position] ^= 1'b1;
    23: `THB_META_DATA_MEM(2, 7) [row][position] ^= 1'b1;
    24: `THB_META_DATA_MEM(3, 0) [row][position] ^= 1'b1;
    25: `THB_META_DATA_MEM(3, 1) [row][position] ^= 1'b1;
    26: `THB_META_DATA_MEM(3, 2) [row][position] ^= 1'b1;
    27: `THB_META_DATA_MEM(3, 3) [row][position] ^= 1'b1;
    28: `THB_META_DATA_MEM(3, 4) [row][position] ^= 1'b1;
    29: `THB_META_DATA_MEM(3, 5) [row][position] ^= 1'b1;
    30: `THB_META_DATA_MEM(3, 6) [row][position] ^= 1'b1;
    31: `THB_META_DATA_MEM(3, 7) [row][position] ^= 1'b1;
    default: ;
  endcase
endfunction

// =============================================================================
// Write-back buffer, two rows an entry
// =============================================================================

function automatic logic [WBB_ROW_W-1:0] wbb_peek(int slice, int row);
  /*verilator no_inline_task*/
  logic [WBB_ROW_W-1:0] value;
  case (slice)
    0: value = `THB_WBB_MEM(0) [row];
    1: value = `THB_WBB_MEM(1) [row];
    2: value = `THB_WBB_MEM(2) [row];
    3: value = `THB_WBB_MEM(3) [row];
    default: value = 'x;
  endcase
  return value;
endfunction

function automatic void wbb_flip(int slice, int row, int position);
  /*verilator no_inline_task*/
  case (slice)
    0: `THB_WBB_MEM(0) [row][position] ^= 1'b1;
    1: `THB_WBB_MEM(1) [row][position] ^= 1'b1;
    2: `THB_WBB_MEM(2) [row][position] ^= 1'b1;
    3: `THB_WBB_MEM(3) [row][position] ^= 1'b1;
    default: ;
  endcase
endfunction

// =============================================================================
// Transit RAMs
// =============================================================================

// The units that protect their transit RAMs bring the backdoors of those
// RAMs. Until the testbench holds them, no transit RAM can be reached and a
// run that asks for transit injections fails at its start.
localparam bit TRANSIT_BACKDOORS = 1'b0;

// Catches a request of cluster c to the line in a transit RAM of its path
// (a store when write is set, else a load) and flips one bit, or two bits of
// one code word, in a data or a control field. Returns the RAM identifier of
// the interface datasheet and the unit of its records, or -1 when nothing
// was flipped.
task automatic transit_inject(int c, addr_t line, bit write, bit control, bit two,
                              output int ram, output int unit);
  /*verilator no_inline_task*/
  ram  = -1;
  unit = -1;
endtask
