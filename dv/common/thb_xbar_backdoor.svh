// =============================================================================
// thb_xbar_backdoor.svh
// Bit flips in the crossbar queue words
// =============================================================================

// Included inside a testbench module that defines XBAR_PATH as the path to
// one thb_xbar instance. Each queue word is stored as its packet, with the
// check bits above it: eight 64-bit payload codes and then the control code
// for write data and response beats, one control code for requests and
// acknowledgements. A flip names one packet bit, or a check bit counted
// from the packet width up.

localparam int XBAR_WD_CODED_W = `THB_XWD_W + 8 * 8 + 8;
localparam int XBAR_RSP_CODED_W = `THB_XRSP_W + 8 * 8 + 6;
localparam int XBAR_REQ_CODED_W = `THB_XREQ_W + 9;
localparam int XBAR_ACK_CODED_W = `THB_XACK_W + 5;

// Write-data RAM of a cluster, word {slice, slot}
function automatic void xbar_wd_flip(int cluster, int word, int bit_index);
  case (cluster)
    0: `XBAR_PATH.gen_wd_cluster[0].u_wd_queue.u_ram.mem_reg[word][bit_index] = ~`XBAR_PATH.gen_wd_cluster[0].u_wd_queue.u_ram.mem_reg[word][bit_index];
    1: `XBAR_PATH.gen_wd_cluster[1].u_wd_queue.u_ram.mem_reg[word][bit_index] = ~`XBAR_PATH.gen_wd_cluster[1].u_wd_queue.u_ram.mem_reg[word][bit_index];
    2: `XBAR_PATH.gen_wd_cluster[2].u_wd_queue.u_ram.mem_reg[word][bit_index] = ~`XBAR_PATH.gen_wd_cluster[2].u_wd_queue.u_ram.mem_reg[word][bit_index];
    3: `XBAR_PATH.gen_wd_cluster[3].u_wd_queue.u_ram.mem_reg[word][bit_index] = ~`XBAR_PATH.gen_wd_cluster[3].u_wd_queue.u_ram.mem_reg[word][bit_index];
    4: `XBAR_PATH.gen_wd_cluster[4].u_wd_queue.u_ram.mem_reg[word][bit_index] = ~`XBAR_PATH.gen_wd_cluster[4].u_wd_queue.u_ram.mem_reg[word][bit_index];
    5: `XBAR_PATH.gen_wd_cluster[5].u_wd_queue.u_ram.mem_reg[word][bit_index] = ~`XBAR_PATH.gen_wd_cluster[5].u_wd_queue.u_ram.mem_reg[word][bit_index];
    6: `XBAR_PATH.gen_wd_cluster[6].u_wd_queue.u_ram.mem_reg[word][bit_index] = ~`XBAR_PATH.gen_wd_cluster[6].u_wd_queue.u_ram.mem_reg[word][bit_index];
    7: `XBAR_PATH.gen_wd_cluster[7].u_wd_queue.u_ram.mem_reg[word][bit_index] = ~`XBAR_PATH.gen_wd_cluster[7].u_wd_queue.u_ram.mem_reg[word][bit_index];
    default: $fatal(1, "no write-data RAM %0d", cluster);
  endcase
endfunction

// Word of the newest write beat of (cluster, slice) in the RAM, or -1
function automatic int xbar_wd_newest(int cluster, int slice);
  logic [1:0] stored;
  logic [2:0] slot;
  stored = 0;
  slot = 0;
  case (cluster)
    0: begin
      stored = 2'(`XBAR_PATH.gen_wd_cluster[0].u_wd_queue.stored_reg[slice*4+:4] != 0);
      slot = `XBAR_PATH.gen_wd_cluster[0].u_wd_queue.wr_slot_reg[slice*3+:3] - 3'd1;
    end
    1: begin
      stored = 2'(`XBAR_PATH.gen_wd_cluster[1].u_wd_queue.stored_reg[slice*4+:4] != 0);
      slot = `XBAR_PATH.gen_wd_cluster[1].u_wd_queue.wr_slot_reg[slice*3+:3] - 3'd1;
    end
    2: begin
      stored = 2'(`XBAR_PATH.gen_wd_cluster[2].u_wd_queue.stored_reg[slice*4+:4] != 0);
      slot = `XBAR_PATH.gen_wd_cluster[2].u_wd_queue.wr_slot_reg[slice*3+:3] - 3'd1;
    end
    3: begin
      stored = 2'(`XBAR_PATH.gen_wd_cluster[3].u_wd_queue.stored_reg[slice*4+:4] != 0);
      slot = `XBAR_PATH.gen_wd_cluster[3].u_wd_queue.wr_slot_reg[slice*3+:3] - 3'd1;
    end
    4: begin
      stored = 2'(`XBAR_PATH.gen_wd_cluster[4].u_wd_queue.stored_reg[slice*4+:4] != 0);
      slot = `XBAR_PATH.gen_wd_cluster[4].u_wd_queue.wr_slot_reg[slice*3+:3] - 3'd1;
    end
    5: begin
      stored = 2'(`XBAR_PATH.gen_wd_cluster[5].u_wd_queue.stored_reg[slice*4+:4] != 0);
      slot = `XBAR_PATH.gen_wd_cluster[5].u_wd_queue.wr_slot_reg[slice*3+:3] - 3'd1;
    end
    6: begin
      stored = 2'(`XBAR_PATH.gen_wd_cluster[6].u_wd_queue.stored_reg[slice*4+:4] != 0);
      slot = `XBAR_PATH.gen_wd_cluster[6].u_wd_queue.wr_slot_reg[slice*3+:3] - 3'd1;
    end
    7: begin
      stored = 2'(`XBAR_PATH.gen_wd_cluster[7].u_wd_queue.stored_reg[slice*4+:4] != 0);
      slot = `XBAR_PATH.gen_wd_cluster[7].u_wd_queue.wr_slot_reg[slice*3+:3] - 3'd1;
    end
    default: $fatal(1, "no write-data RAM %0d", cluster);
  endcase
  return (stored != 0) ? slice * 8 + int'(slot) : -1;
endfunction

// Response RAM of a slice, word {cluster, slot}
function automatic void xbar_rsp_flip(int slice, int word, int bit_index);
  case (slice)
    0: `XBAR_PATH.u_rsp.gen_voq_slice[0].gen_ram.u_voq.u_ram.mem_reg[word][bit_index] = ~`XBAR_PATH.u_rsp.gen_voq_slice[0].gen_ram.u_voq.u_ram.mem_reg[word][bit_index];
    1: `XBAR_PATH.u_rsp.gen_voq_slice[1].gen_ram.u_voq.u_ram.mem_reg[word][bit_index] = ~`XBAR_PATH.u_rsp.gen_voq_slice[1].gen_ram.u_voq.u_ram.mem_reg[word][bit_index];
    2: `XBAR_PATH.u_rsp.gen_voq_slice[2].gen_ram.u_voq.u_ram.mem_reg[word][bit_index] = ~`XBAR_PATH.u_rsp.gen_voq_slice[2].gen_ram.u_voq.u_ram.mem_reg[word][bit_index];
    3: `XBAR_PATH.u_rsp.gen_voq_slice[3].gen_ram.u_voq.u_ram.mem_reg[word][bit_index] = ~`XBAR_PATH.u_rsp.gen_voq_slice[3].gen_ram.u_voq.u_ram.mem_reg[word][bit_index];
    default: $fatal(1, "no response RAM %0d", slice);
  endcase
endfunction

// Word of the newest response beat of (slice, cluster) in the RAM, or -1
function automatic int xbar_rsp_newest(int slice, int cluster);
  logic       stored;
  logic [2:0] slot;
  stored = 0;
  slot = 0;
  case (slice)
    0: begin
      stored = (`XBAR_PATH.u_rsp.gen_voq_slice[0].gen_ram.u_voq.stored_reg[cluster*4+:4] != 0);
      slot = `XBAR_PATH.u_rsp.gen_voq_slice[0].gen_ram.u_voq.wr_slot_reg[cluster*3+:3] - 3'd1;
    end
    1: begin
      stored = (`XBAR_PATH.u_rsp.gen_voq_slice[1].gen_ram.u_voq.stored_reg[cluster*4+:4] != 0);
      slot = `XBAR_PATH.u_rsp.gen_voq_slice[1].gen_ram.u_voq.wr_slot_reg[cluster*3+:3] - 3'd1;
    end
    2: begin
      stored = (`XBAR_PATH.u_rsp.gen_voq_slice[2].gen_ram.u_voq.stored_reg[cluster*4+:4] != 0);
      slot = `XBAR_PATH.u_rsp.gen_voq_slice[2].gen_ram.u_voq.wr_slot_reg[cluster*3+:3] - 3'd1;
    end
    3: begin
      stored = (`XBAR_PATH.u_rsp.gen_voq_slice[3].gen_ram.u_voq.stored_reg[cluster*4+:4] != 0);
      slot = `XBAR_PATH.u_rsp.gen_voq_slice[3].gen_ram.u_voq.wr_slot_reg[cluster*3+:3] - 3'd1;
    end
    default: $fatal(1, "no response RAM %0d", slice);
  endcase
  return stored ? cluster * 8 + int'(slot) : -1;
endfunction

// Request queue (cluster, slice), entry slot
function automatic void xbar_req_flip(int cluster, int slice, int slot, int bit_index);
  case (slice * 8 + cluster)
    0: `XBAR_PATH.gen_slice[0].u_req_slice.gen_cluster[0].u_req_queue.entries_reg[slot][bit_index] = ~`XBAR_PATH.gen_slice[0].u_req_slice.gen_cluster[0].u_req_queue.entries_reg[slot][bit_index];
    1: `XBAR_PATH.gen_slice[0].u_req_slice.gen_cluster[1].u_req_queue.entries_reg[slot][bit_index] = ~`XBAR_PATH.gen_slice[0].u_req_slice.gen_cluster[1].u_req_queue.entries_reg[slot][bit_index];
    2: `XBAR_PATH.gen_slice[0].u_req_slice.gen_cluster[2].u_req_queue.entries_reg[slot][bit_index] = ~`XBAR_PATH.gen_slice[0].u_req_slice.gen_cluster[2].u_req_queue.entries_reg[slot][bit_index];
    3: `XBAR_PATH.gen_slice[0].u_req_slice.gen_cluster[3].u_req_queue.entries_reg[slot][bit_index] = ~`XBAR_PATH.gen_slice[0].u_req_slice.gen_cluster[3].u_req_queue.entries_reg[slot][bit_index];
    4: `XBAR_PATH.gen_slice[0].u_req_slice.gen_cluster[4].u_req_queue.entries_reg[slot][bit_index] = ~`XBAR_PATH.gen_slice[0].u_req_slice.gen_cluster[4].u_req_queue.entries_reg[slot][bit_index];
    5: `XBAR_PATH.gen_slice[0].u_req_slice.gen_cluster[5].u_req_queue.entries_reg[slot][bit_index] = ~`XBAR_PATH.gen_slice[0].u_req_slice.gen_cluster[5].u_req_queue.entries_reg[slot][bit_index];
    6: `XBAR_PATH.gen_slice[0].u_req_slice.gen_cluster[6].u_req_queue.entries_reg[slot][bit_index] = ~`XBAR_PATH.gen_slice[0].u_req_slice.gen_cluster[6].u_req_queue.entries_reg[slot][bit_index];
    7: `XBAR_PATH.gen_slice[0].u_req_slice.gen_cluster[7].u_req_queue.entries_reg[slot][bit_index] = ~`XBAR_PATH.gen_slice[0].u_req_slice.gen_cluster[7].u_req_queue.entries_reg[slot][bit_index];
    8: `XBAR_PATH.gen_slice[1].u_req_slice.gen_cluster[0].u_req_queue.entries_reg[slot][bit_index] = ~`XBAR_PATH.gen_slice[1].u_req_slice.gen_cluster[0].u_req_queue.entries_reg[slot][bit_index];
    9: `XBAR_PATH.gen_slice[1].u_req_slice.gen_cluster[1].u_req_queue.entries_reg[slot][bit_index] = ~`XBAR_PATH.gen_slice[1].u_req_slice.gen_cluster[1].u_req_queue.entries_reg[slot][bit_index];
    10: `XBAR_PATH.gen_slice[1].u_req_slice.gen_cluster[2].u_req_queue.entries_reg[slot][bit_index] = ~`XBAR_PATH.gen_slice[1].u_req_slice.gen_cluster[2].u_req_queue.entries_reg[slot][bit_index];
    11: `XBAR_PATH.gen_slice[1].u_req_slice.gen_cluster[3].u_req_queue.entries_reg[slot][bit_index] = ~`XBAR_PATH.gen_slice[1].u_req_slice.gen_cluster[3].u_req_queue.entries_reg[slot][bit_index];
    12: `XBAR_PATH.gen_slice[1].u_req_slice.gen_cluster[4].u_req_queue.entries_reg[slot][bit_index] = ~`XBAR_PATH.gen_slice[1].u_req_slice.gen_cluster[4].u_req_queue.entries_reg[slot][bit_index];
    13: `XBAR_PATH.gen_slice[1].u_req_slice.gen_cluster[5].u_req_queue.entries_reg[slot][bit_index] = ~`XBAR_PATH.gen_slice[1].u_req_slice.gen_cluster[5].u_req_queue.entries_reg[slot][bit_index];
    14: `XBAR_PATH.gen_slice[1].u_req_slice.gen_cluster[6].u_req_queue.entries_reg[slot][bit_index] = ~`XBAR_PATH.gen_slice[1].u_req_slice.gen_cluster[6].u_req_queue.entries_reg[slot][bit_index];
    15: `XBAR_PATH.gen_slice[1].u_req_slice.gen_cluster[7].u_req_queue.entries_reg[slot][bit_index] = ~`XBAR_PATH.gen_slice[1].u_req_slice.gen_cluster[7].u_req_queue.entries_reg[slot][bit_index];
    16: `XBAR_PATH.gen_slice[2].u_req_slice.gen_cluster[0].u_req_queue.entries_reg[slot][bit_index] = ~`XBAR_PATH.gen_slice[2].u_req_slice.gen_cluster[0].u_req_queue.entries_reg[slot][bit_index];
    17: `XBAR_PATH.gen_slice[2].u_req_slice.gen_cluster[1].u_req_queue.entries_reg[slot][bit_index] = ~`XBAR_PATH.gen_slice[2].u_req_slice.gen_cluster[1].u_req_queue.entries_reg[slot][bit_index];
    18: `XBAR_PATH.gen_slice[2].u_req_slice.gen_cluster[2].u_req_queue.entries_reg[slot][bit_index] = ~`XBAR_PATH.gen_slice[2].u_req_slice.gen_cluster[2].u_req_queue.entries_reg[slot][bit_index];
    19: `XBAR_PATH.gen_slice[2].u_req_slice.gen_cluster[3].u_req_queue.entries_reg[slot][bit_index] = ~`XBAR_PATH.gen_slice[2].u_req_slice.gen_cluster[3].u_req_queue.entries_reg[slot][bit_index];
    20: `XBAR_PATH.gen_slice[2].u_req_slice.gen_cluster[4].u_req_queue.entries_reg[slot][bit_index] = ~`XBAR_PATH.gen_slice[2].u_req_slice.gen_cluster[4].u_req_queue.entries_reg[slot][bit_index];
    21: `XBAR_PATH.gen_slice[2].u_req_slice.gen_cluster[5].u_req_queue.entries_reg[slot][bit_index] = ~`XBAR_PATH.gen_slice[2].u_req_slice.gen_cluster[5].u_req_queue.entries_reg[slot][bit_index];
    22: `XBAR_PATH.gen_slice[2].u_req_slice.gen_cluster[6].u_req_queue.entries_reg[slot][bit_index] = ~`XBAR_PATH.gen_slice[2].u_req_slice.gen_cluster[6].u_req_queue.entries_reg[slot][bit_index];
    23: `XBAR_PATH.gen_slice[2].u_req_slice.gen_cluster[7].u_req_queue.entries_reg[slot][bit_index] = ~`XBAR_PATH.gen_slice[2].u_req_slice.gen_cluster[7].u_req_queue.entries_reg[slot][bit_index];
    24: `XBAR_PATH.gen_slice[3].u_req_slice.gen_cluster[0].u_req_queue.entries_reg[slot][bit_index] = ~`XBAR_PATH.gen_slice[3].u_req_slice.gen_cluster[0].u_req_queue.entries_reg[slot][bit_index];
    25: `XBAR_PATH.gen_slice[3].u_req_slice.gen_cluster[1].u_req_queue.entries_reg[slot][bit_index] = ~`XBAR_PATH.gen_slice[3].u_req_slice.gen_cluster[1].u_req_queue.entries_reg[slot][bit_index];
    26: `XBAR_PATH.gen_slice[3].u_req_slice.gen_cluster[2].u_req_queue.entries_reg[slot][bit_index] = ~`XBAR_PATH.gen_slice[3].u_req_slice.gen_cluster[2].u_req_queue.entries_reg[slot][bit_index];
    27: `XBAR_PATH.gen_slice[3].u_req_slice.gen_cluster[3].u_req_queue.entries_reg[slot][bit_index] = ~`XBAR_PATH.gen_slice[3].u_req_slice.gen_cluster[3].u_req_queue.entries_reg[slot][bit_index];
    28: `XBAR_PATH.gen_slice[3].u_req_slice.gen_cluster[4].u_req_queue.entries_reg[slot][bit_index] = ~`XBAR_PATH.gen_slice[3].u_req_slice.gen_cluster[4].u_req_queue.entries_reg[slot][bit_index];
    29: `XBAR_PATH.gen_slice[3].u_req_slice.gen_cluster[5].u_req_queue.entries_reg[slot][bit_index] = ~`XBAR_PATH.gen_slice[3].u_req_slice.gen_cluster[5].u_req_queue.entries_reg[slot][bit_index];
    30: `XBAR_PATH.gen_slice[3].u_req_slice.gen_cluster[6].u_req_queue.entries_reg[slot][bit_index] = ~`XBAR_PATH.gen_slice[3].u_req_slice.gen_cluster[6].u_req_queue.entries_reg[slot][bit_index];
    31: `XBAR_PATH.gen_slice[3].u_req_slice.gen_cluster[7].u_req_queue.entries_reg[slot][bit_index] = ~`XBAR_PATH.gen_slice[3].u_req_slice.gen_cluster[7].u_req_queue.entries_reg[slot][bit_index];
    default: $fatal(1, "no request queue %0d %0d", cluster, slice);
  endcase
endfunction

// Slot of the newest request of (cluster, slice), or -1
function automatic int xbar_req_newest(int cluster, int slice);
  int count;
  int slot;
  count = 0;
  slot = 0;
  case (slice * 8 + cluster)
    0: begin
      count = int'(`XBAR_PATH.gen_slice[0].u_req_slice.gen_cluster[0].u_req_queue.count_reg);
      slot = int'(`XBAR_PATH.gen_slice[0].u_req_slice.gen_cluster[0].u_req_queue.wr_ptr_reg);
    end
    1: begin
      count = int'(`XBAR_PATH.gen_slice[0].u_req_slice.gen_cluster[1].u_req_queue.count_reg);
      slot = int'(`XBAR_PATH.gen_slice[0].u_req_slice.gen_cluster[1].u_req_queue.wr_ptr_reg);
    end
    2: begin
      count = int'(`XBAR_PATH.gen_slice[0].u_req_slice.gen_cluster[2].u_req_queue.count_reg);
      slot = int'(`XBAR_PATH.gen_slice[0].u_req_slice.gen_cluster[2].u_req_queue.wr_ptr_reg);
    end
    3: begin
      count = int'(`XBAR_PATH.gen_slice[0].u_req_slice.gen_cluster[3].u_req_queue.count_reg);
      slot = int'(`XBAR_PATH.gen_slice[0].u_req_slice.gen_cluster[3].u_req_queue.wr_ptr_reg);
    end
    4: begin
      count = int'(`XBAR_PATH.gen_slice[0].u_req_slice.gen_cluster[4].u_req_queue.count_reg);
      slot = int'(`XBAR_PATH.gen_slice[0].u_req_slice.gen_cluster[4].u_req_queue.wr_ptr_reg);
    end
    5: begin
      count = int'(`XBAR_PATH.gen_slice[0].u_req_slice.gen_cluster[5].u_req_queue.count_reg);
      slot = int'(`XBAR_PATH.gen_slice[0].u_req_slice.gen_cluster[5].u_req_queue.wr_ptr_reg);
    end
    6: begin
      count = int'(`XBAR_PATH.gen_slice[0].u_req_slice.gen_cluster[6].u_req_queue.count_reg);
      slot = int'(`XBAR_PATH.gen_slice[0].u_req_slice.gen_cluster[6].u_req_queue.wr_ptr_reg);
    end
    7: begin
      count = int'(`XBAR_PATH.gen_slice[0].u_req_slice.gen_cluster[7].u_req_queue.count_reg);
      slot = int'(`XBAR_PATH.gen_slice[0].u_req_slice.gen_cluster[7].u_req_queue.wr_ptr_reg);
    end
    8: begin
      count = int'(`XBAR_PATH.gen_slice[1].u_req_slice.gen_cluster[0].u_req_queue.count_reg);
      slot = int'(`XBAR_PATH.gen_slice[1].u_req_slice.gen_cluster[0].u_req_queue.wr_ptr_reg);
    end
    9: begin
      count = int'(`XBAR_PATH.gen_slice[1].u_req_slice.gen_cluster[1].u_req_queue.count_reg);
      slot = int'(`XBAR_PATH.gen_slice[1].u_req_slice.gen_cluster[1].u_req_queue.wr_ptr_reg);
    end
    10: begin
      count = int'(`XBAR_PATH.gen_slice[1].u_req_slice.gen_cluster[2].u_req_queue.count_reg);
      slot = int'(`XBAR_PATH.gen_slice[1].u_req_slice.gen_cluster[2].u_req_queue.wr_ptr_reg);
    end
    11: begin
      count = int'(`XBAR_PATH.gen_slice[1].u_req_slice.gen_cluster[3].u_req_queue.count_reg);
      slot = int'(`XBAR_PATH.gen_slice[1].u_req_slice.gen_cluster[3].u_req_queue.wr_ptr_reg);
    end
    12: begin
      count = int'(`XBAR_PATH.gen_slice[1].u_req_slice.gen_cluster[4].u_req_queue.count_reg);
      slot = int'(`XBAR_PATH.gen_slice[1].u_req_slice.gen_cluster[4].u_req_queue.wr_ptr_reg);
    end
    13: begin
      count = int'(`XBAR_PATH.gen_slice[1].u_req_slice.gen_cluster[5].u_req_queue.count_reg);
      slot = int'(`XBAR_PATH.gen_slice[1].u_req_slice.gen_cluster[5].u_req_queue.wr_ptr_reg);
    end
    14: begin
      count = int'(`XBAR_PATH.gen_slice[1].u_req_slice.gen_cluster[6].u_req_queue.count_reg);
      slot = int'(`XBAR_PATH.gen_slice[1].u_req_slice.gen_cluster[6].u_req_queue.wr_ptr_reg);
    end
    15: begin
      count = int'(`XBAR_PATH.gen_slice[1].u_req_slice.gen_cluster[7].u_req_queue.count_reg);
      slot = int'(`XBAR_PATH.gen_slice[1].u_req_slice.gen_cluster[7].u_req_queue.wr_ptr_reg);
    end
    16: begin
      count = int'(`XBAR_PATH.gen_slice[2].u_req_slice.gen_cluster[0].u_req_queue.count_reg);
      slot = int'(`XBAR_PATH.gen_slice[2].u_req_slice.gen_cluster[0].u_req_queue.wr_ptr_reg);
    end
    17: begin
      count = int'(`XBAR_PATH.gen_slice[2].u_req_slice.gen_cluster[1].u_req_queue.count_reg);
      slot = int'(`XBAR_PATH.gen_slice[2].u_req_slice.gen_cluster[1].u_req_queue.wr_ptr_reg);
    end
    18: begin
      count = int'(`XBAR_PATH.gen_slice[2].u_req_slice.gen_cluster[2].u_req_queue.count_reg);
      slot = int'(`XBAR_PATH.gen_slice[2].u_req_slice.gen_cluster[2].u_req_queue.wr_ptr_reg);
    end
    19: begin
      count = int'(`XBAR_PATH.gen_slice[2].u_req_slice.gen_cluster[3].u_req_queue.count_reg);
      slot = int'(`XBAR_PATH.gen_slice[2].u_req_slice.gen_cluster[3].u_req_queue.wr_ptr_reg);
    end
    20: begin
      count = int'(`XBAR_PATH.gen_slice[2].u_req_slice.gen_cluster[4].u_req_queue.count_reg);
      slot = int'(`XBAR_PATH.gen_slice[2].u_req_slice.gen_cluster[4].u_req_queue.wr_ptr_reg);
    end
    21: begin
      count = int'(`XBAR_PATH.gen_slice[2].u_req_slice.gen_cluster[5].u_req_queue.count_reg);
      slot = int'(`XBAR_PATH.gen_slice[2].u_req_slice.gen_cluster[5].u_req_queue.wr_ptr_reg);
    end
    22: begin
      count = int'(`XBAR_PATH.gen_slice[2].u_req_slice.gen_cluster[6].u_req_queue.count_reg);
      slot = int'(`XBAR_PATH.gen_slice[2].u_req_slice.gen_cluster[6].u_req_queue.wr_ptr_reg);
    end
    23: begin
      count = int'(`XBAR_PATH.gen_slice[2].u_req_slice.gen_cluster[7].u_req_queue.count_reg);
      slot = int'(`XBAR_PATH.gen_slice[2].u_req_slice.gen_cluster[7].u_req_queue.wr_ptr_reg);
    end
    24: begin
      count = int'(`XBAR_PATH.gen_slice[3].u_req_slice.gen_cluster[0].u_req_queue.count_reg);
      slot = int'(`XBAR_PATH.gen_slice[3].u_req_slice.gen_cluster[0].u_req_queue.wr_ptr_reg);
    end
    25: begin
      count = int'(`XBAR_PATH.gen_slice[3].u_req_slice.gen_cluster[1].u_req_queue.count_reg);
      slot = int'(`XBAR_PATH.gen_slice[3].u_req_slice.gen_cluster[1].u_req_queue.wr_ptr_reg);
    end
    26: begin
      count = int'(`XBAR_PATH.gen_slice[3].u_req_slice.gen_cluster[2].u_req_queue.count_reg);
      slot = int'(`XBAR_PATH.gen_slice[3].u_req_slice.gen_cluster[2].u_req_queue.wr_ptr_reg);
    end
    27: begin
      count = int'(`XBAR_PATH.gen_slice[3].u_req_slice.gen_cluster[3].u_req_queue.count_reg);
      slot = int'(`XBAR_PATH.gen_slice[3].u_req_slice.gen_cluster[3].u_req_queue.wr_ptr_reg);
    end
    28: begin
      count = int'(`XBAR_PATH.gen_slice[3].u_req_slice.gen_cluster[4].u_req_queue.count_reg);
      slot = int'(`XBAR_PATH.gen_slice[3].u_req_slice.gen_cluster[4].u_req_queue.wr_ptr_reg);
    end
    29: begin
      count = int'(`XBAR_PATH.gen_slice[3].u_req_slice.gen_cluster[5].u_req_queue.count_reg);
      slot = int'(`XBAR_PATH.gen_slice[3].u_req_slice.gen_cluster[5].u_req_queue.wr_ptr_reg);
    end
    30: begin
      count = int'(`XBAR_PATH.gen_slice[3].u_req_slice.gen_cluster[6].u_req_queue.count_reg);
      slot = int'(`XBAR_PATH.gen_slice[3].u_req_slice.gen_cluster[6].u_req_queue.wr_ptr_reg);
    end
    31: begin
      count = int'(`XBAR_PATH.gen_slice[3].u_req_slice.gen_cluster[7].u_req_queue.count_reg);
      slot = int'(`XBAR_PATH.gen_slice[3].u_req_slice.gen_cluster[7].u_req_queue.wr_ptr_reg);
    end
    default: $fatal(1, "no request queue %0d %0d", cluster, slice);
  endcase
  // The oldest request sits in a head register, and the FIFO behind it holds
  // one entry fewer than the queue
  return (count != 0) ? (slot + `THB_XREQ_QDEPTH - 2) % (`THB_XREQ_QDEPTH - 1) : -1;
endfunction

// Acknowledgement queue (slice, cluster), entry slot
function automatic void xbar_ack_flip(int slice, int cluster, int slot, int bit_index);
  case (slice * 8 + cluster)
    0: `XBAR_PATH.u_ack.gen_voq_slice[0].gen_flop.gen_voq_cluster[0].u_voq.entries_reg[slot][bit_index] = ~`XBAR_PATH.u_ack.gen_voq_slice[0].gen_flop.gen_voq_cluster[0].u_voq.entries_reg[slot][bit_index];
    1: `XBAR_PATH.u_ack.gen_voq_slice[0].gen_flop.gen_voq_cluster[1].u_voq.entries_reg[slot][bit_index] = ~`XBAR_PATH.u_ack.gen_voq_slice[0].gen_flop.gen_voq_cluster[1].u_voq.entries_reg[slot][bit_index];
    2: `XBAR_PATH.u_ack.gen_voq_slice[0].gen_flop.gen_voq_cluster[2].u_voq.entries_reg[slot][bit_index] = ~`XBAR_PATH.u_ack.gen_voq_slice[0].gen_flop.gen_voq_cluster[2].u_voq.entries_reg[slot][bit_index];
    3: `XBAR_PATH.u_ack.gen_voq_slice[0].gen_flop.gen_voq_cluster[3].u_voq.entries_reg[slot][bit_index] = ~`XBAR_PATH.u_ack.gen_voq_slice[0].gen_flop.gen_voq_cluster[3].u_voq.entries_reg[slot][bit_index];
    4: `XBAR_PATH.u_ack.gen_voq_slice[0].gen_flop.gen_voq_cluster[4].u_voq.entries_reg[slot][bit_index] = ~`XBAR_PATH.u_ack.gen_voq_slice[0].gen_flop.gen_voq_cluster[4].u_voq.entries_reg[slot][bit_index];
    5: `XBAR_PATH.u_ack.gen_voq_slice[0].gen_flop.gen_voq_cluster[5].u_voq.entries_reg[slot][bit_index] = ~`XBAR_PATH.u_ack.gen_voq_slice[0].gen_flop.gen_voq_cluster[5].u_voq.entries_reg[slot][bit_index];
    6: `XBAR_PATH.u_ack.gen_voq_slice[0].gen_flop.gen_voq_cluster[6].u_voq.entries_reg[slot][bit_index] = ~`XBAR_PATH.u_ack.gen_voq_slice[0].gen_flop.gen_voq_cluster[6].u_voq.entries_reg[slot][bit_index];
    7: `XBAR_PATH.u_ack.gen_voq_slice[0].gen_flop.gen_voq_cluster[7].u_voq.entries_reg[slot][bit_index] = ~`XBAR_PATH.u_ack.gen_voq_slice[0].gen_flop.gen_voq_cluster[7].u_voq.entries_reg[slot][bit_index];
    8: `XBAR_PATH.u_ack.gen_voq_slice[1].gen_flop.gen_voq_cluster[0].u_voq.entries_reg[slot][bit_index] = ~`XBAR_PATH.u_ack.gen_voq_slice[1].gen_flop.gen_voq_cluster[0].u_voq.entries_reg[slot][bit_index];
    9: `XBAR_PATH.u_ack.gen_voq_slice[1].gen_flop.gen_voq_cluster[1].u_voq.entries_reg[slot][bit_index] = ~`XBAR_PATH.u_ack.gen_voq_slice[1].gen_flop.gen_voq_cluster[1].u_voq.entries_reg[slot][bit_index];
    10: `XBAR_PATH.u_ack.gen_voq_slice[1].gen_flop.gen_voq_cluster[2].u_voq.entries_reg[slot][bit_index] = ~`XBAR_PATH.u_ack.gen_voq_slice[1].gen_flop.gen_voq_cluster[2].u_voq.entries_reg[slot][bit_index];
    11: `XBAR_PATH.u_ack.gen_voq_slice[1].gen_flop.gen_voq_cluster[3].u_voq.entries_reg[slot][bit_index] = ~`XBAR_PATH.u_ack.gen_voq_slice[1].gen_flop.gen_voq_cluster[3].u_voq.entries_reg[slot][bit_index];
    12: `XBAR_PATH.u_ack.gen_voq_slice[1].gen_flop.gen_voq_cluster[4].u_voq.entries_reg[slot][bit_index] = ~`XBAR_PATH.u_ack.gen_voq_slice[1].gen_flop.gen_voq_cluster[4].u_voq.entries_reg[slot][bit_index];
    13: `XBAR_PATH.u_ack.gen_voq_slice[1].gen_flop.gen_voq_cluster[5].u_voq.entries_reg[slot][bit_index] = ~`XBAR_PATH.u_ack.gen_voq_slice[1].gen_flop.gen_voq_cluster[5].u_voq.entries_reg[slot][bit_index];
    14: `XBAR_PATH.u_ack.gen_voq_slice[1].gen_flop.gen_voq_cluster[6].u_voq.entries_reg[slot][bit_index] = ~`XBAR_PATH.u_ack.gen_voq_slice[1].gen_flop.gen_voq_cluster[6].u_voq.entries_reg[slot][bit_index];
    15: `XBAR_PATH.u_ack.gen_voq_slice[1].gen_flop.gen_voq_cluster[7].u_voq.entries_reg[slot][bit_index] = ~`XBAR_PATH.u_ack.gen_voq_slice[1].gen_flop.gen_voq_cluster[7].u_voq.entries_reg[slot][bit_index];
    16: `XBAR_PATH.u_ack.gen_voq_slice[2].gen_flop.gen_voq_cluster[0].u_voq.entries_reg[slot][bit_index] = ~`XBAR_PATH.u_ack.gen_voq_slice[2].gen_flop.gen_voq_cluster[0].u_voq.entries_reg[slot][bit_index];
    17: `XBAR_PATH.u_ack.gen_voq_slice[2].gen_flop.gen_voq_cluster[1].u_voq.entries_reg[slot][bit_index] = ~`XBAR_PATH.u_ack.gen_voq_slice[2].gen_flop.gen_voq_cluster[1].u_voq.entries_reg[slot][bit_index];
    18: `XBAR_PATH.u_ack.gen_voq_slice[2].gen_flop.gen_voq_cluster[2].u_voq.entries_reg[slot][bit_index] = ~`XBAR_PATH.u_ack.gen_voq_slice[2].gen_flop.gen_voq_cluster[2].u_voq.entries_reg[slot][bit_index];
    19: `XBAR_PATH.u_ack.gen_voq_slice[2].gen_flop.gen_voq_cluster[3].u_voq.entries_reg[slot][bit_index] = ~`XBAR_PATH.u_ack.gen_voq_slice[2].gen_flop.gen_voq_cluster[3].u_voq.entries_reg[slot][bit_index];
    20: `XBAR_PATH.u_ack.gen_voq_slice[2].gen_flop.gen_voq_cluster[4].u_voq.entries_reg[slot][bit_index] = ~`XBAR_PATH.u_ack.gen_voq_slice[2].gen_flop.gen_voq_cluster[4].u_voq.entries_reg[slot][bit_index];
    21: `XBAR_PATH.u_ack.gen_voq_slice[2].gen_flop.gen_voq_cluster[5].u_voq.entries_reg[slot][bit_index] = ~`XBAR_PATH.u_ack.gen_voq_slice[2].gen_flop.gen_voq_cluster[5].u_voq.entries_reg[slot][bit_index];
    22: `XBAR_PATH.u_ack.gen_voq_slice[2].gen_flop.gen_voq_cluster[6].u_voq.entries_reg[slot][bit_index] = ~`XBAR_PATH.u_ack.gen_voq_slice[2].gen_flop.gen_voq_cluster[6].u_voq.entries_reg[slot][bit_index];
    23: `XBAR_PATH.u_ack.gen_voq_slice[2].gen_flop.gen_voq_cluster[7].u_voq.entries_reg[slot][bit_index] = ~`XBAR_PATH.u_ack.gen_voq_slice[2].gen_flop.gen_voq_cluster[7].u_voq.entries_reg[slot][bit_index];
    24: `XBAR_PATH.u_ack.gen_voq_slice[3].gen_flop.gen_voq_cluster[0].u_voq.entries_reg[slot][bit_index] = ~`XBAR_PATH.u_ack.gen_voq_slice[3].gen_flop.gen_voq_cluster[0].u_voq.entries_reg[slot][bit_index];
    25: `XBAR_PATH.u_ack.gen_voq_slice[3].gen_flop.gen_voq_cluster[1].u_voq.entries_reg[slot][bit_index] = ~`XBAR_PATH.u_ack.gen_voq_slice[3].gen_flop.gen_voq_cluster[1].u_voq.entries_reg[slot][bit_index];
    26: `XBAR_PATH.u_ack.gen_voq_slice[3].gen_flop.gen_voq_cluster[2].u_voq.entries_reg[slot][bit_index] = ~`XBAR_PATH.u_ack.gen_voq_slice[3].gen_flop.gen_voq_cluster[2].u_voq.entries_reg[slot][bit_index];
    27: `XBAR_PATH.u_ack.gen_voq_slice[3].gen_flop.gen_voq_cluster[3].u_voq.entries_reg[slot][bit_index] = ~`XBAR_PATH.u_ack.gen_voq_slice[3].gen_flop.gen_voq_cluster[3].u_voq.entries_reg[slot][bit_index];
    28: `XBAR_PATH.u_ack.gen_voq_slice[3].gen_flop.gen_voq_cluster[4].u_voq.entries_reg[slot][bit_index] = ~`XBAR_PATH.u_ack.gen_voq_slice[3].gen_flop.gen_voq_cluster[4].u_voq.entries_reg[slot][bit_index];
    29: `XBAR_PATH.u_ack.gen_voq_slice[3].gen_flop.gen_voq_cluster[5].u_voq.entries_reg[slot][bit_index] = ~`XBAR_PATH.u_ack.gen_voq_slice[3].gen_flop.gen_voq_cluster[5].u_voq.entries_reg[slot][bit_index];
    30: `XBAR_PATH.u_ack.gen_voq_slice[3].gen_flop.gen_voq_cluster[6].u_voq.entries_reg[slot][bit_index] = ~`XBAR_PATH.u_ack.gen_voq_slice[3].gen_flop.gen_voq_cluster[6].u_voq.entries_reg[slot][bit_index];
    31: `XBAR_PATH.u_ack.gen_voq_slice[3].gen_flop.gen_voq_cluster[7].u_voq.entries_reg[slot][bit_index] = ~`XBAR_PATH.u_ack.gen_voq_slice[3].gen_flop.gen_voq_cluster[7].u_voq.entries_reg[slot][bit_index];
    default: $fatal(1, "no acknowledgement queue %0d %0d", slice, cluster);
  endcase
endfunction

// Slot of the newest acknowledgement of (slice, cluster), or -1
function automatic int xbar_ack_newest(int slice, int cluster);
  int count;
  int slot;
  count = 0;
  slot = 0;
  case (slice * 8 + cluster)
    0: begin
      count = int'(`XBAR_PATH.u_ack.gen_voq_slice[0].gen_flop.gen_voq_cluster[0].u_voq.count_reg);
      slot = int'(`XBAR_PATH.u_ack.gen_voq_slice[0].gen_flop.gen_voq_cluster[0].u_voq.wr_ptr_reg);
    end
    1: begin
      count = int'(`XBAR_PATH.u_ack.gen_voq_slice[0].gen_flop.gen_voq_cluster[1].u_voq.count_reg);
      slot = int'(`XBAR_PATH.u_ack.gen_voq_slice[0].gen_flop.gen_voq_cluster[1].u_voq.wr_ptr_reg);
    end
    2: begin
      count = int'(`XBAR_PATH.u_ack.gen_voq_slice[0].gen_flop.gen_voq_cluster[2].u_voq.count_reg);
      slot = int'(`XBAR_PATH.u_ack.gen_voq_slice[0].gen_flop.gen_voq_cluster[2].u_voq.wr_ptr_reg);
    end
    3: begin
      count = int'(`XBAR_PATH.u_ack.gen_voq_slice[0].gen_flop.gen_voq_cluster[3].u_voq.count_reg);
      slot = int'(`XBAR_PATH.u_ack.gen_voq_slice[0].gen_flop.gen_voq_cluster[3].u_voq.wr_ptr_reg);
    end
    4: begin
      count = int'(`XBAR_PATH.u_ack.gen_voq_slice[0].gen_flop.gen_voq_cluster[4].u_voq.count_reg);
      slot = int'(`XBAR_PATH.u_ack.gen_voq_slice[0].gen_flop.gen_voq_cluster[4].u_voq.wr_ptr_reg);
    end
    5: begin
      count = int'(`XBAR_PATH.u_ack.gen_voq_slice[0].gen_flop.gen_voq_cluster[5].u_voq.count_reg);
      slot = int'(`XBAR_PATH.u_ack.gen_voq_slice[0].gen_flop.gen_voq_cluster[5].u_voq.wr_ptr_reg);
    end
    6: begin
      count = int'(`XBAR_PATH.u_ack.gen_voq_slice[0].gen_flop.gen_voq_cluster[6].u_voq.count_reg);
      slot = int'(`XBAR_PATH.u_ack.gen_voq_slice[0].gen_flop.gen_voq_cluster[6].u_voq.wr_ptr_reg);
    end
    7: begin
      count = int'(`XBAR_PATH.u_ack.gen_voq_slice[0].gen_flop.gen_voq_cluster[7].u_voq.count_reg);
      slot = int'(`XBAR_PATH.u_ack.gen_voq_slice[0].gen_flop.gen_voq_cluster[7].u_voq.wr_ptr_reg);
    end
    8: begin
      count = int'(`XBAR_PATH.u_ack.gen_voq_slice[1].gen_flop.gen_voq_cluster[0].u_voq.count_reg);
      slot = int'(`XBAR_PATH.u_ack.gen_voq_slice[1].gen_flop.gen_voq_cluster[0].u_voq.wr_ptr_reg);
    end
    9: begin
      count = int'(`XBAR_PATH.u_ack.gen_voq_slice[1].gen_flop.gen_voq_cluster[1].u_voq.count_reg);
      slot = int'(`XBAR_PATH.u_ack.gen_voq_slice[1].gen_flop.gen_voq_cluster[1].u_voq.wr_ptr_reg);
    end
    10: begin
      count = int'(`XBAR_PATH.u_ack.gen_voq_slice[1].gen_flop.gen_voq_cluster[2].u_voq.count_reg);
      slot = int'(`XBAR_PATH.u_ack.gen_voq_slice[1].gen_flop.gen_voq_cluster[2].u_voq.wr_ptr_reg);
    end
    11: begin
      count = int'(`XBAR_PATH.u_ack.gen_voq_slice[1].gen_flop.gen_voq_cluster[3].u_voq.count_reg);
      slot = int'(`XBAR_PATH.u_ack.gen_voq_slice[1].gen_flop.gen_voq_cluster[3].u_voq.wr_ptr_reg);
    end
    12: begin
      count = int'(`XBAR_PATH.u_ack.gen_voq_slice[1].gen_flop.gen_voq_cluster[4].u_voq.count_reg);
      slot = int'(`XBAR_PATH.u_ack.gen_voq_slice[1].gen_flop.gen_voq_cluster[4].u_voq.wr_ptr_reg);
    end
    13: begin
      count = int'(`XBAR_PATH.u_ack.gen_voq_slice[1].gen_flop.gen_voq_cluster[5].u_voq.count_reg);
      slot = int'(`XBAR_PATH.u_ack.gen_voq_slice[1].gen_flop.gen_voq_cluster[5].u_voq.wr_ptr_reg);
    end
    14: begin
      count = int'(`XBAR_PATH.u_ack.gen_voq_slice[1].gen_flop.gen_voq_cluster[6].u_voq.count_reg);
      slot = int'(`XBAR_PATH.u_ack.gen_voq_slice[1].gen_flop.gen_voq_cluster[6].u_voq.wr_ptr_reg);
    end
    15: begin
      count = int'(`XBAR_PATH.u_ack.gen_voq_slice[1].gen_flop.gen_voq_cluster[7].u_voq.count_reg);
      slot = int'(`XBAR_PATH.u_ack.gen_voq_slice[1].gen_flop.gen_voq_cluster[7].u_voq.wr_ptr_reg);
    end
    16: begin
      count = int'(`XBAR_PATH.u_ack.gen_voq_slice[2].gen_flop.gen_voq_cluster[0].u_voq.count_reg);
      slot = int'(`XBAR_PATH.u_ack.gen_voq_slice[2].gen_flop.gen_voq_cluster[0].u_voq.wr_ptr_reg);
    end
    17: begin
      count = int'(`XBAR_PATH.u_ack.gen_voq_slice[2].gen_flop.gen_voq_cluster[1].u_voq.count_reg);
      slot = int'(`XBAR_PATH.u_ack.gen_voq_slice[2].gen_flop.gen_voq_cluster[1].u_voq.wr_ptr_reg);
    end
    18: begin
      count = int'(`XBAR_PATH.u_ack.gen_voq_slice[2].gen_flop.gen_voq_cluster[2].u_voq.count_reg);
      slot = int'(`XBAR_PATH.u_ack.gen_voq_slice[2].gen_flop.gen_voq_cluster[2].u_voq.wr_ptr_reg);
    end
    19: begin
      count = int'(`XBAR_PATH.u_ack.gen_voq_slice[2].gen_flop.gen_voq_cluster[3].u_voq.count_reg);
      slot = int'(`XBAR_PATH.u_ack.gen_voq_slice[2].gen_flop.gen_voq_cluster[3].u_voq.wr_ptr_reg);
    end
    20: begin
      count = int'(`XBAR_PATH.u_ack.gen_voq_slice[2].gen_flop.gen_voq_cluster[4].u_voq.count_reg);
      slot = int'(`XBAR_PATH.u_ack.gen_voq_slice[2].gen_flop.gen_voq_cluster[4].u_voq.wr_ptr_reg);
    end
    21: begin
      count = int'(`XBAR_PATH.u_ack.gen_voq_slice[2].gen_flop.gen_voq_cluster[5].u_voq.count_reg);
      slot = int'(`XBAR_PATH.u_ack.gen_voq_slice[2].gen_flop.gen_voq_cluster[5].u_voq.wr_ptr_reg);
    end
    22: begin
      count = int'(`XBAR_PATH.u_ack.gen_voq_slice[2].gen_flop.gen_voq_cluster[6].u_voq.count_reg);
      slot = int'(`XBAR_PATH.u_ack.gen_voq_slice[2].gen_flop.gen_voq_cluster[6].u_voq.wr_ptr_reg);
    end
    23: begin
      count = int'(`XBAR_PATH.u_ack.gen_voq_slice[2].gen_flop.gen_voq_cluster[7].u_voq.count_reg);
      slot = int'(`XBAR_PATH.u_ack.gen_voq_slice[2].gen_flop.gen_voq_cluster[7].u_voq.wr_ptr_reg);
    end
    24: begin
      count = int'(`XBAR_PATH.u_ack.gen_voq_slice[3].gen_flop.gen_voq_cluster[0].u_voq.count_reg);
      slot = int'(`XBAR_PATH.u_ack.gen_voq_slice[3].gen_flop.gen_voq_cluster[0].u_voq.wr_ptr_reg);
    end
    25: begin
      count = int'(`XBAR_PATH.u_ack.gen_voq_slice[3].gen_flop.gen_voq_cluster[1].u_voq.count_reg);
      slot = int'(`XBAR_PATH.u_ack.gen_voq_slice[3].gen_flop.gen_voq_cluster[1].u_voq.wr_ptr_reg);
    end
    26: begin
      count = int'(`XBAR_PATH.u_ack.gen_voq_slice[3].gen_flop.gen_voq_cluster[2].u_voq.count_reg);
      slot = int'(`XBAR_PATH.u_ack.gen_voq_slice[3].gen_flop.gen_voq_cluster[2].u_voq.wr_ptr_reg);
    end
    27: begin
      count = int'(`XBAR_PATH.u_ack.gen_voq_slice[3].gen_flop.gen_voq_cluster[3].u_voq.count_reg);
      slot = int'(`XBAR_PATH.u_ack.gen_voq_slice[3].gen_flop.gen_voq_cluster[3].u_voq.wr_ptr_reg);
    end
    28: begin
      count = int'(`XBAR_PATH.u_ack.gen_voq_slice[3].gen_flop.gen_voq_cluster[4].u_voq.count_reg);
      slot = int'(`XBAR_PATH.u_ack.gen_voq_slice[3].gen_flop.gen_voq_cluster[4].u_voq.wr_ptr_reg);
    end
    29: begin
      count = int'(`XBAR_PATH.u_ack.gen_voq_slice[3].gen_flop.gen_voq_cluster[5].u_voq.count_reg);
      slot = int'(`XBAR_PATH.u_ack.gen_voq_slice[3].gen_flop.gen_voq_cluster[5].u_voq.wr_ptr_reg);
    end
    30: begin
      count = int'(`XBAR_PATH.u_ack.gen_voq_slice[3].gen_flop.gen_voq_cluster[6].u_voq.count_reg);
      slot = int'(`XBAR_PATH.u_ack.gen_voq_slice[3].gen_flop.gen_voq_cluster[6].u_voq.wr_ptr_reg);
    end
    31: begin
      count = int'(`XBAR_PATH.u_ack.gen_voq_slice[3].gen_flop.gen_voq_cluster[7].u_voq.count_reg);
      slot = int'(`XBAR_PATH.u_ack.gen_voq_slice[3].gen_flop.gen_voq_cluster[7].u_voq.wr_ptr_reg);
    end
    default: $fatal(1, "no acknowledgement queue %0d %0d", slice, cluster);
  endcase
  return (count != 0) ? (slot + `THB_XACK_QDEPTH - 1) % `THB_XACK_QDEPTH : -1;
endfunction
