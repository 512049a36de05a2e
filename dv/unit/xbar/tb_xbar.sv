// =============================================================================
// tb_xbar.sv
// Unit test for the crossbar
// =============================================================================

`include "thb_defs.vh"

module tb_xbar;

  localparam int CLUSTERS = `THB_NUM_CLUSTERS;
  localparam int SLICES = `THB_NUM_SLICES;
  localparam int SLICE_W = `THB_SLICE_W;
  localparam int CLUSTER_W = `THB_CLUSTER_W;
  localparam int REQ_W = `THB_XREQ_W;
  localparam int WD_W = `THB_XWD_W;
  localparam int RSP_W = `THB_XRSP_W;
  localparam int ACK_W = `THB_XACK_W;
  localparam int PAIRS = CLUSTERS * SLICES;
  localparam int EVT_W = `THB_EVT_W;

  localparam int REQ_DEPTH = `THB_XREQ_QDEPTH;
  localparam int WD_DEPTH = `THB_XWD_QDEPTH;
  localparam int RSP_DEPTH = `THB_XRSP_QDEPTH;
  localparam int ACK_DEPTH = `THB_XACK_QDEPTH;

  localparam int LATENCY_LIMIT = 2;
  localparam int THROUGHPUT_TARGET_PCT = 90;
  localparam int THROUGHPUT_WARMUP = 2000;
  localparam int THROUGHPUT_WINDOW = 20000;
  localparam int STALL_WARMUP = 500;
  localparam int STALL_WINDOW = 5000;
  localparam longint DRAIN_LIMIT = 5000;
  localparam longint WATCHDOG_CYCLES = 200000;

  // ===========================================================================
  // Clock, reset and the design
  // ===========================================================================

  logic                        clk;
  logic                        rst_n;

  logic [        CLUSTERS-1:0] s_req_valid;
  logic [CLUSTERS*SLICE_W-1:0] s_req_slice;
  logic [  CLUSTERS*REQ_W-1:0] s_req_data;
  logic [           PAIRS-1:0] m_req_credit;
  logic [        CLUSTERS-1:0] s_wd_valid;
  logic [CLUSTERS*SLICE_W-1:0] s_wd_slice;
  logic [   CLUSTERS*WD_W-1:0] s_wd_data;
  logic [           PAIRS-1:0] m_wd_credit;
  logic [        CLUSTERS-1:0] m_rsp_valid;
  logic [        CLUSTERS-1:0] m_rsp_ready;
  logic [  CLUSTERS*RSP_W-1:0] m_rsp_data;
  logic [        CLUSTERS-1:0] m_ack_valid;
  logic [        CLUSTERS-1:0] m_ack_ready;
  logic [  CLUSTERS*ACK_W-1:0] m_ack_data;

  logic [          SLICES-1:0] m_req_valid;
  logic [          SLICES-1:0] m_req_ready;
  logic [    SLICES*REQ_W-1:0] m_req_data;
  logic [SLICES*CLUSTER_W-1:0] m_req_cluster;
  logic [           PAIRS-1:0] s_req_admit;
  logic [          SLICES-1:0] m_wd_valid;
  logic [          SLICES-1:0] m_wd_ready;
  logic [     SLICES*WD_W-1:0] m_wd_data;
  logic [          SLICES-1:0] s_rsp_valid;
  logic [SLICES*CLUSTER_W-1:0] s_rsp_cluster;
  logic [    SLICES*RSP_W-1:0] s_rsp_data;
  logic [           PAIRS-1:0] m_rsp_credit;
  logic [          SLICES-1:0] s_ack_valid;
  logic [SLICES*CLUSTER_W-1:0] s_ack_cluster;
  logic [    SLICES*ACK_W-1:0] s_ack_data;
  logic [           PAIRS-1:0] m_ack_credit;
  logic                        m_evt_valid;
  logic [               EVT_W-1:0] m_evt_data;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  thb_xbar u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_req_valid  (s_req_valid),
      .s_req_slice  (s_req_slice),
      .s_req_data   (s_req_data),
      .m_req_credit (m_req_credit),
      .s_wd_valid   (s_wd_valid),
      .s_wd_slice   (s_wd_slice),
      .s_wd_data    (s_wd_data),
      .m_wd_credit  (m_wd_credit),
      .m_rsp_valid  (m_rsp_valid),
      .m_rsp_ready  (m_rsp_ready),
      .m_rsp_data   (m_rsp_data),
      .m_ack_valid  (m_ack_valid),
      .m_ack_ready  (m_ack_ready),
      .m_ack_data   (m_ack_data),
      .m_req_valid  (m_req_valid),
      .m_req_ready  (m_req_ready),
      .m_req_data   (m_req_data),
      .m_req_cluster(m_req_cluster),
      .s_req_admit  (s_req_admit),
      .m_wd_valid   (m_wd_valid),
      .m_wd_ready   (m_wd_ready),
      .m_wd_data    (m_wd_data),
      .s_rsp_valid  (s_rsp_valid),
      .s_rsp_cluster(s_rsp_cluster),
      .s_rsp_data   (s_rsp_data),
      .m_rsp_credit (m_rsp_credit),
      .s_ack_valid  (s_ack_valid),
      .s_ack_cluster(s_ack_cluster),
      .s_ack_data   (s_ack_data),
      .m_ack_credit (m_ack_credit),
      .m_evt_valid  (m_evt_valid),
      .m_evt_data   (m_evt_data)
  );

  // ===========================================================================
  // Knobs, set by the sequence below
  // ===========================================================================

  int unsigned             p_req;
  int unsigned             p_wd;
  int unsigned             p_rsp;
  int unsigned             p_ack;
  int unsigned             p_req_ready;
  int unsigned             p_wd_ready;
  int unsigned             p_admit;
  int unsigned             p_rsp_ready;
  int unsigned             p_ack_ready;

  int                      reset_cycles;
  bit                      first_access;
  bit                      directed_go;
  int                      directed_cluster;
  int                      directed_slice;
  bit                      measuring;
  bit                      unloaded;
  bit                      whole_packets;
  bit                      reads_only;
  bit                      long_writes;
  int                      active_clusters;
  int                      active_slices;

  // Directed error cases
  bit                      single_beats;
  bit                      fatal_expected;
  int                      inject_op;
  int                      inject_req         [   PAIRS];
  int                      inject_rsp         [   PAIRS];
  int                      inject_ack         [   PAIRS];
  logic        [EVT_W-1:0] records            [$];
  int                      error_cases_run;

  // ===========================================================================
  // Scoreboard state
  // ===========================================================================

  // Request and write-data queues are indexed c*SLICES+s, responses s*CLUSTERS+c
  logic        [REQ_W-1:0] exp_req          [   PAIRS] [$];
  longint                  exp_req_cycle    [   PAIRS] [$];
  logic        [ WD_W-1:0] wd_owed          [   PAIRS] [$];
  logic        [ WD_W-1:0] wd_sent          [   PAIRS] [$];
  logic        [ WD_W-1:0] exp_mwd          [  SLICES] [$];
  logic        [RSP_W-1:0] exp_rsp          [   PAIRS] [$];
  longint                  exp_rsp_cycle    [   PAIRS] [$];
  logic        [ACK_W-1:0] exp_ack          [   PAIRS] [$];
  longint                  exp_ack_cycle    [   PAIRS] [$];

  int                      req_credit       [   PAIRS];
  int                      wd_credit        [   PAIRS];
  int                      rsp_credit       [   PAIRS];
  int                      ack_credit       [   PAIRS];

  // Response packet in progress per slice and cluster
  int                      rsp_beats_left   [   PAIRS];
  int                      rsp_beat_index   [   PAIRS];
  int                      open_source      [CLUSTERS];
  int                      slice_target     [  SLICES];

  longint                  cycle;
  int unsigned             sequence_number;

  // Figures
  longint                  count_req;
  longint                  count_wd;
  longint                  count_rsp;
  longint                  count_ack;
  int                      req_lat_min;
  int                      req_lat_max;
  int                      rsp_lat_min;
  int                      rsp_lat_max;
  int                      ack_lat_min;
  int                      ack_lat_max;
  longint                  req_lat_sum;
  longint                  req_lat_count;
  longint                  rsp_lat_sum;
  longint                  rsp_lat_count;
  longint                  delivered        [  SLICES];
  longint                  acks_delivered   [  SLICES];
  longint                  reqs_delivered   [  SLICES];
  longint                  beats_delivered  [  SLICES];

  // ===========================================================================
  // Reference rules
  // ===========================================================================

  function automatic int beats_for(logic [`THB_XOP_W-1:0] op, logic [`THB_SIZE_W-1:0] size);
    if (op == `THB_XOP_ATOMIC) return 1;
    if (op != `THB_XOP_WRITE) return 0;
    case (size)
      `THB_SIZE_32, `THB_SIZE_64: return 1;
      `THB_SIZE_128: return 2;
      default: return 4;
    endcase
  endfunction

  function automatic logic [WD_W-1:0] random_wide_wd();
    logic [WD_W-1:0] value;
    for (int k = 0; k < WD_W; k += 32) value[k+:32] = $urandom();
    return value;
  endfunction

  function automatic logic [RSP_W-1:0] random_wide_rsp();
    logic [RSP_W-1:0] value;
    for (int k = 0; k < RSP_W; k += 32) value[k+:32] = $urandom();
    return value;
  endfunction

  function automatic logic [REQ_W-1:0] random_wide_req();
    logic [REQ_W-1:0] value;
    for (int k = 0; k < REQ_W; k += 32) value[k+:32] = $urandom();
    return value;
  endfunction

  function automatic bit chance(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  task automatic fail(string what);
    $display("MISMATCH cycle %0d: %s", cycle, what);
    $fatal(1, "tb_xbar failed");
  endtask

  // ===========================================================================
  // Senders
  // ===========================================================================

  task automatic send_req(int c, int s, int force_op);
    logic [REQ_W-1:0] packet;
    logic [WD_W-1:0] beat;
    int beats;
    int op_pick;
    packet  = random_wide_req();
    op_pick = (force_op >= 0) ? force_op : $urandom_range(9);
    if (force_op < 0 && reads_only) op_pick = 0;
    if (force_op < 0 && long_writes) op_pick = 3;
    case (op_pick)
      0, 1, 2: packet[`THB_XREQ_OP_MSB:`THB_XREQ_OP_LSB] = `THB_XOP_READ;
      3, 4, 5, 6: packet[`THB_XREQ_OP_MSB:`THB_XREQ_OP_LSB] = `THB_XOP_WRITE;
      7: packet[`THB_XREQ_OP_MSB:`THB_XREQ_OP_LSB] = `THB_XOP_ATOMIC;
      8: packet[`THB_XREQ_OP_MSB:`THB_XREQ_OP_LSB] = `THB_XOP_SYS_BARRIER;
      default: packet[`THB_XREQ_OP_MSB:`THB_XREQ_OP_LSB] = `THB_XOP_SYS_ACQUIRE;
    endcase
    // Directed writes are single beats, so they never wait for data
    if (force_op >= 0) packet[`THB_XREQ_SIZE_MSB:`THB_XREQ_SIZE_LSB] = `THB_SIZE_64;
    if (force_op < 0 && long_writes) packet[`THB_XREQ_SIZE_MSB:`THB_XREQ_SIZE_LSB] = `THB_SIZE_256;
    packet[`THB_XREQ_INDEX_MSB:`THB_XREQ_INDEX_LSB] = sequence_number[6:0];
    sequence_number++;
    beats = beats_for(packet[`THB_XREQ_OP_MSB:`THB_XREQ_OP_LSB],
                      packet[`THB_XREQ_SIZE_MSB:`THB_XREQ_SIZE_LSB]);
    for (int b = 0; b < beats; b++) begin
      beat = random_wide_wd();
      beat[`THB_XWD_LAST] = (b == beats - 1);
      wd_owed[c*SLICES+s].push_back(beat);
    end
    exp_req[c*SLICES+s].push_back(packet);
    exp_req_cycle[c*SLICES+s].push_back(cycle + 1);
    req_credit[c*SLICES+s]--;
    s_req_valid[c] <= 1'b1;
    s_req_slice[c*SLICE_W+:SLICE_W] <= SLICE_W'(s);
    s_req_data[c*REQ_W+:REQ_W] <= packet;
  endtask

  task automatic send_wd(int c, int s);
    logic [WD_W-1:0] beat;
    beat = wd_owed[c*SLICES+s].pop_front();
    wd_sent[c*SLICES+s].push_back(beat);
    wd_credit[c*SLICES+s]--;
    s_wd_valid[c] <= 1'b1;
    s_wd_slice[c*SLICE_W+:SLICE_W] <= SLICE_W'(s);
    s_wd_data[c*WD_W+:WD_W] <= beat;
  endtask

  // The slice number sits in the low data bits so the receiver can find the
  // queue a beat came from.
  task automatic send_rsp(int s, int c);
    logic [RSP_W-1:0] beat;
    int q;
    int length;
    q = s * CLUSTERS + c;
    if (rsp_beats_left[q] == 0) begin
      length = single_beats ? 1 : 1 << $urandom_range(2);
      rsp_beats_left[q] = length;
      rsp_beat_index[q] = 0;
    end
    beat = random_wide_rsp();
    beat[1:0] = 2'(s);
    beat[4:2] = 3'(c);
    beat[`THB_XRSP_BEAT_MSB:`THB_XRSP_BEAT_LSB] = 2'(rsp_beat_index[q]);
    beat[`THB_XRSP_LAST] = (rsp_beats_left[q] == 1);
    rsp_beats_left[q]--;
    rsp_beat_index[q]++;
    exp_rsp[q].push_back(beat);
    exp_rsp_cycle[q].push_back(cycle + 1);
    rsp_credit[q]--;
    s_rsp_valid[s] <= 1'b1;
    s_rsp_cluster[s*CLUSTER_W+:CLUSTER_W] <= CLUSTER_W'(c);
    s_rsp_data[s*RSP_W+:RSP_W] <= beat;
  endtask

  task automatic send_ack(int s, int c);
    logic [ACK_W-1:0] ack;
    int q;
    q = s * CLUSTERS + c;
    ack = ACK_W'($urandom());
    ack[`THB_XACK_INDEX_LSB+:2] = 2'(s);
    exp_ack[q].push_back(ack);
    exp_ack_cycle[q].push_back(cycle + 1);
    ack_credit[q]--;
    s_ack_valid[s] <= 1'b1;
    s_ack_cluster[s*CLUSTER_W+:CLUSTER_W] <= CLUSTER_W'(c);
    s_ack_data[s*ACK_W+:ACK_W] <= ack;
  endtask

  // ===========================================================================
  // Scoreboard bookkeeping
  // ===========================================================================

  task automatic clear_state();
    for (int q = 0; q < PAIRS; q++) begin
      exp_req[q].delete();
      exp_req_cycle[q].delete();
      wd_owed[q].delete();
      wd_sent[q].delete();
      exp_rsp[q].delete();
      exp_rsp_cycle[q].delete();
      exp_ack[q].delete();
      exp_ack_cycle[q].delete();
      req_credit[q]     = REQ_DEPTH;
      wd_credit[q]      = WD_DEPTH;
      rsp_credit[q]     = RSP_DEPTH;
      ack_credit[q]     = ACK_DEPTH;
      rsp_beats_left[q] = 0;
      rsp_beat_index[q] = 0;
    end
    for (int s = 0; s < SLICES; s++) exp_mwd[s].delete();
    for (int c = 0; c < CLUSTERS; c++) open_source[c] = -1;
    for (int q = 0; q < PAIRS; q++) begin
      inject_req[q] = 0;
      inject_rsp[q] = 0;
      inject_ack[q] = 0;
    end
    for (int s = 0; s < SLICES; s++) slice_target[s] = -1;
  endtask

  function automatic int outstanding();
    int total = 0;
    for (int q = 0; q < PAIRS; q++) begin
      total += exp_req[q].size() + wd_owed[q].size() + wd_sent[q].size();
      total += exp_rsp[q].size() + exp_ack[q].size();
      total += rsp_beats_left[q];
    end
    for (int s = 0; s < SLICES; s++) total += exp_mwd[s].size();
    return total;
  endfunction

  function automatic bit credits_home();
    for (int q = 0; q < PAIRS; q++) begin
      if (req_credit[q] != REQ_DEPTH || wd_credit[q] != WD_DEPTH) return 0;
      if (rsp_credit[q] != RSP_DEPTH || ack_credit[q] != ACK_DEPTH) return 0;
    end
    return 1;
  endfunction

  task automatic note_latency(string channel, int latency);
    if (channel == "req") begin
      req_lat_sum += longint'(latency);
      req_lat_count++;
    end else if (channel == "rsp") begin
      rsp_lat_sum += longint'(latency);
      rsp_lat_count++;
    end
    if (!unloaded) return;
    if (latency > LATENCY_LIMIT) begin
      fail($sformatf("unloaded %s latency %0d cycles, limit %0d", channel, latency, LATENCY_LIMIT));
    end
    case (channel)
      "req": begin
        req_lat_min = (latency < req_lat_min) ? latency : req_lat_min;
        req_lat_max = (latency > req_lat_max) ? latency : req_lat_max;
      end
      "rsp": begin
        rsp_lat_min = (latency < rsp_lat_min) ? latency : rsp_lat_min;
        rsp_lat_max = (latency > rsp_lat_max) ? latency : rsp_lat_max;
      end
      default: begin
        ack_lat_min = (latency < ack_lat_min) ? latency : ack_lat_min;
        ack_lat_max = (latency > ack_lat_max) ? latency : ack_lat_max;
      end
    endcase
  endtask

  // ===========================================================================
  // Receivers
  // ===========================================================================

  task automatic take_credits();
    for (int c = 0; c < CLUSTERS; c++) begin
      for (int s = 0; s < SLICES; s++) begin
        if (m_req_credit[c*SLICES+s]) req_credit[c*SLICES+s]++;
        if (m_wd_credit[c*SLICES+s]) wd_credit[c*SLICES+s]++;
        if (m_rsp_credit[s*CLUSTERS+c]) rsp_credit[s*CLUSTERS+c]++;
        if (m_ack_credit[s*CLUSTERS+c]) ack_credit[s*CLUSTERS+c]++;
        if (req_credit[c*SLICES+s] > REQ_DEPTH)
          fail($sformatf("request credit overflow c%0d s%0d", c, s));
        if (wd_credit[c*SLICES+s] > WD_DEPTH)
          fail($sformatf("write credit overflow c%0d s%0d", c, s));
        if (rsp_credit[s*CLUSTERS+c] > RSP_DEPTH)
          fail($sformatf("response credit overflow s%0d c%0d", s, c));
        if (ack_credit[s*CLUSTERS+c] > ACK_DEPTH)
          fail($sformatf("ack credit overflow s%0d c%0d", s, c));
      end
    end
  endtask

  task automatic take_requests();
    for (int s = 0; s < SLICES; s++) begin
      int c;
      int q;
      int beats;
      logic [REQ_W-1:0] expected;
      if (m_req_valid[s] && !s_req_admit[s*CLUSTERS+int'(m_req_cluster[s*CLUSTER_W+:CLUSTER_W])]) begin
        fail($sformatf("slice %0d offered a request of a cluster it does not admit", s));
      end
      if (!(m_req_valid[s] && m_req_ready[s])) continue;
      c = int'(m_req_cluster[s*CLUSTER_W+:CLUSTER_W]);
      q = c * SLICES + s;
      if (exp_req[q].size() == 0)
        fail($sformatf("unexpected request at slice %0d from cluster %0d", s, c));
      expected = exp_req[q].pop_front();
      if (m_req_data[s*REQ_W+:REQ_W] !== expected) begin
        fail($sformatf(
             "request c%0d s%0d: got %h expected %h", c, s, m_req_data[s*REQ_W+:REQ_W], expected));
      end
      note_latency("req", int'(cycle - exp_req_cycle[q].pop_front()));
      beats = beats_for(
          expected[`THB_XREQ_OP_MSB:`THB_XREQ_OP_LSB],
          expected[`THB_XREQ_SIZE_MSB:`THB_XREQ_SIZE_LSB]
      );
      if (wd_sent[q].size() < beats) begin
        fail($sformatf("request c%0d s%0d granted before its %0d write beats were sent", c, s, beats
             ));
      end
      for (int b = 0; b < beats; b++) exp_mwd[s].push_back(wd_sent[q].pop_front());
      if (measuring) reqs_delivered[s]++;
      count_req++;
    end
  endtask

  task automatic take_write_data();
    for (int s = 0; s < SLICES; s++) begin
      logic [WD_W-1:0] expected;
      if (!(m_wd_valid[s] && m_wd_ready[s])) continue;
      if (exp_mwd[s].size() == 0) fail($sformatf("unexpected write beat at slice %0d", s));
      expected = exp_mwd[s].pop_front();
      if (fatal_expected) expected[`THB_XWD_POISON_MSB:`THB_XWD_POISON_LSB] = '1;
      if (m_wd_data[s*WD_W+:WD_W] !== expected) begin
        fail($sformatf(
             "write beat at slice %0d: got %h expected %h", s, m_wd_data[s*WD_W+:WD_W], expected));
      end
      if (measuring) beats_delivered[s]++;
      count_wd++;
    end
  endtask

  task automatic take_responses();
    for (int c = 0; c < CLUSTERS; c++) begin
      logic [RSP_W-1:0] beat;
      logic [RSP_W-1:0] expected;
      int s;
      int q;
      if (!(m_rsp_valid[c] && m_rsp_ready[c])) continue;
      beat = m_rsp_data[c*RSP_W+:RSP_W];
      s = int'(beat[1:0]);
      q = s * CLUSTERS + c;
      if (exp_rsp[q].size() == 0)
        fail($sformatf("unexpected response beat at cluster %0d from slice %0d", c, s));
      expected = exp_rsp[q].pop_front();
      if (fatal_expected) expected[`THB_XRSP_ERR] = 1'b1;
      if (beat !== expected) begin
        fail($sformatf("response s%0d c%0d: got %h expected %h", s, c, beat, expected));
      end
      if (open_source[c] >= 0 && open_source[c] != s) begin
        fail(
            $sformatf(
            "cluster %0d got a beat of slice %0d inside a packet of slice %0d", c, s, open_source[c]
            ));
      end
      open_source[c] = beat[`THB_XRSP_LAST] ? -1 : s;
      note_latency("rsp", int'(cycle - exp_rsp_cycle[q].pop_front()));
      if (measuring) delivered[s]++;
      count_rsp++;
    end
  endtask

  task automatic take_acks();
    for (int c = 0; c < CLUSTERS; c++) begin
      logic [ACK_W-1:0] ack;
      logic [ACK_W-1:0] expected;
      int s;
      int q;
      if (!(m_ack_valid[c] && m_ack_ready[c])) continue;
      ack = m_ack_data[c*ACK_W+:ACK_W];
      s   = int'(ack[`THB_XACK_INDEX_LSB+:2]);
      q   = s * CLUSTERS + c;
      if (exp_ack[q].size() == 0)
        fail($sformatf("unexpected acknowledgement at cluster %0d from slice %0d", c, s));
      expected = exp_ack[q].pop_front();
      if (fatal_expected) expected[`THB_XACK_ERR] = 1'b1;
      if (ack !== expected)
        fail($sformatf("acknowledgement s%0d c%0d: got %h expected %h", s, c, ack, expected));
      note_latency("ack", int'(cycle - exp_ack_cycle[q].pop_front()));
      if (measuring) acks_delivered[s]++;
      count_ack++;
    end
  endtask

  // ===========================================================================
  // Stimulus for the next cycle
  // ===========================================================================

  task automatic drive_idle(bit garbage);
    for (int c = 0; c < CLUSTERS; c++) begin
      s_req_valid[c] <= garbage ? chance(50) : 1'b0;
      s_wd_valid[c] <= garbage ? chance(50) : 1'b0;
      s_req_slice[c*SLICE_W+:SLICE_W] <= SLICE_W'($urandom());
      s_wd_slice[c*SLICE_W+:SLICE_W] <= SLICE_W'($urandom());
      s_req_data[c*REQ_W+:REQ_W] <= random_wide_req();
      s_wd_data[c*WD_W+:WD_W] <= random_wide_wd();
    end
    for (int s = 0; s < SLICES; s++) begin
      s_rsp_valid[s] <= garbage ? chance(50) : 1'b0;
      s_ack_valid[s] <= garbage ? chance(50) : 1'b0;
      s_rsp_cluster[s*CLUSTER_W+:CLUSTER_W] <= CLUSTER_W'($urandom());
      s_ack_cluster[s*CLUSTER_W+:CLUSTER_W] <= CLUSTER_W'($urandom());
      s_rsp_data[s*RSP_W+:RSP_W] <= random_wide_rsp();
      s_ack_data[s*ACK_W+:ACK_W] <= ACK_W'($urandom());
    end
  endtask

  task automatic drive_ready();
    for (int s = 0; s < SLICES; s++) begin
      m_req_ready[s] <= chance(p_req_ready);
      m_wd_ready[s]  <= chance(p_wd_ready);
      for (int c = 0; c < CLUSTERS; c++) s_req_admit[s*CLUSTERS+c] <= chance(p_admit);
    end
    for (int c = 0; c < CLUSTERS; c++) begin
      m_rsp_ready[c] <= chance(p_rsp_ready);
      m_ack_ready[c] <= chance(p_ack_ready);
    end
  endtask

  // Each sender picks a random target among those it holds a credit for
  task automatic drive_traffic();
    for (int c = 0; c < active_clusters; c++) begin
      int start = $urandom_range(active_slices - 1);
      if (chance(p_req)) begin
        for (int k = 0; k < active_slices; k++) begin
          int s = (start + k) % active_slices;
          if (req_credit[c*SLICES+s] > 0) begin
            send_req(c, s, -1);
            break;
          end
        end
      end
      start = $urandom_range(SLICES - 1);
      if (chance(p_wd)) begin
        for (int k = 0; k < SLICES; k++) begin
          int s = (start + k) % SLICES;
          if (wd_credit[c*SLICES+s] > 0 && wd_owed[c*SLICES+s].size() > 0) begin
            send_wd(c, s);
            break;
          end
        end
      end
    end
    for (int s = 0; s < SLICES; s++) begin
      int start = $urandom_range(CLUSTERS - 1);
      if (whole_packets && chance(p_rsp)) begin
        // Like a slice reading a line, a packet starts only with room for all
        // of it and then goes out back to back
        if (slice_target[s] < 0) begin
          int length = 1 << $urandom_range(2);
          for (int k = 0; k < CLUSTERS; k++) begin
            int c = (start + k) % CLUSTERS;
            if (rsp_credit[s*CLUSTERS+c] >= length) begin
              slice_target[s] = c;
              rsp_beats_left[s*CLUSTERS+c] = length;
              rsp_beat_index[s*CLUSTERS+c] = 0;
              break;
            end
          end
        end
        if (slice_target[s] >= 0) begin
          int c = slice_target[s];
          send_rsp(s, c);
          if (rsp_beats_left[s*CLUSTERS+c] == 0) slice_target[s] = -1;
        end
      end else if (chance(p_rsp)) begin
        for (int k = 0; k < CLUSTERS; k++) begin
          int c = (start + k) % CLUSTERS;
          if (rsp_credit[s*CLUSTERS+c] > 0) begin
            send_rsp(s, c);
            break;
          end
        end
      end
      start = $urandom_range(CLUSTERS - 1);
      if (chance(p_ack)) begin
        for (int k = 0; k < CLUSTERS; k++) begin
          int c = (start + k) % CLUSTERS;
          if (ack_credit[s*CLUSTERS+c] > 0) begin
            send_ack(s, c);
            break;
          end
        end
      end
    end
  endtask

  // Write beats still owed by the clusters are sent whenever a credit allows
  task automatic drive_owed_beats();
    for (int c = 0; c < CLUSTERS; c++) begin
      for (int s = 0; s < SLICES; s++) begin
        if (wd_credit[c*SLICES+s] > 0 && wd_owed[c*SLICES+s].size() > 0) begin
          send_wd(c, s);
          break;
        end
      end
    end
  endtask

  // Packets asked for by the directed error cases, one per port and cycle
  task automatic drive_injections();
    for (int c = 0; c < CLUSTERS; c++) begin
      for (int s = 0; s < SLICES; s++) begin
        if (inject_req[c*SLICES+s] > 0 && req_credit[c*SLICES+s] > 0) begin
          send_req(c, s, inject_op);
          inject_req[c*SLICES+s]--;
          break;
        end
      end
    end
    for (int s = 0; s < SLICES; s++) begin
      for (int c = 0; c < CLUSTERS; c++) begin
        if (inject_rsp[s*CLUSTERS+c] > 0 && rsp_credit[s*CLUSTERS+c] > 0) begin
          send_rsp(s, c);
          inject_rsp[s*CLUSTERS+c]--;
          break;
        end
      end
      for (int c = 0; c < CLUSTERS; c++) begin
        if (inject_ack[s*CLUSTERS+c] > 0 && ack_credit[s*CLUSTERS+c] > 0) begin
          send_ack(s, c);
          inject_ack[s*CLUSTERS+c]--;
          break;
        end
      end
    end
  endtask

  // Finish response packets that were started, so no cluster stays held
  task automatic drive_open_packets();
    for (int s = 0; s < SLICES; s++) begin
      for (int c = 0; c < CLUSTERS; c++) begin
        if (rsp_beats_left[s*CLUSTERS+c] > 0 && rsp_credit[s*CLUSTERS+c] > 0) begin
          send_rsp(s, c);
          break;
        end
      end
    end
  endtask

  // ===========================================================================
  // Cycle loop
  // ===========================================================================

  bit generating;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("WATCHDOG: no end after %0d cycles", cycle);
      $fatal(1, "tb_xbar hung");
    end

    if (!rst_n) begin
      // Nothing may be offered or returned while in reset
      if (m_req_valid != '0 || m_wd_valid != '0 || m_rsp_valid != '0 || m_ack_valid != '0) begin
        fail("valid asserted during reset");
      end
      if (m_req_credit != '0 || m_wd_credit != '0 || m_rsp_credit != '0 || m_ack_credit != '0) begin
        fail("credit returned during reset");
      end
      clear_state();
      drive_idle(1'b1);
      drive_ready();
      if (reset_cycles > 1) begin
        reset_cycles--;
      end else begin
        reset_cycles = 0;
        rst_n <= 1'b1;
        drive_idle(1'b0);
        // Access in the first cycle after reset on every channel
        if (first_access) begin
          send_req(0, 1, 3);
          send_wd(0, 1);
          send_req(5, 2, 0);
          send_rsp(2, 5);
          send_ack(3, 7);
        end
      end
    end else begin
      take_credits();
      take_requests();
      take_write_data();
      take_responses();
      take_acks();

      drive_idle(1'b0);
      drive_ready();
      if (reset_cycles > 0) begin
        rst_n <= 1'b0;
      end else if (directed_go) begin
        directed_go = 1'b0;
        send_req(directed_cluster, directed_slice, 3);
        send_wd(directed_cluster, directed_slice);
        send_rsp(directed_slice, directed_cluster);
        send_ack(directed_slice, directed_cluster);
      end else if (generating) begin
        drive_traffic();
      end else begin
        drive_injections();
        drive_owed_beats();
        drive_open_packets();
      end
    end
    cycle <= cycle + 1;
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  task automatic set_knobs(int unsigned inject, int unsigned ready, int unsigned admit);
    p_req       = inject;
    p_wd        = inject;
    p_rsp       = inject;
    p_ack       = inject;
    p_req_ready = ready;
    p_wd_ready  = ready;
    p_admit     = admit;
    p_rsp_ready = ready;
    p_ack_ready = ready;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain(string label);
    longint start;
    generating = 1'b0;
    set_knobs(0, 100, 100);
    start = cycle;
    while (outstanding() != 0 || !credits_home()) begin
      @(posedge clk);
      if (cycle - start > DRAIN_LIMIT) begin
        $display("DRAIN %s: %0d items outstanding after %0d cycles", label, outstanding(),
                 DRAIN_LIMIT);
        $fatal(1, "tb_xbar did not drain");
      end
    end
    wait_cycles(4);
    if (outstanding() != 0 || !credits_home()) fail($sformatf("drain %s: late traffic", label));
    $display("DRAIN %s: empty, every credit home, after %0d cycles", label, cycle - start);
  endtask

  task automatic random_phase(string label, int cycles);
    int unsigned inject = 20 + $urandom_range(70);
    int unsigned ready = 30 + $urandom_range(60);
    int unsigned admit = 40 + $urandom_range(55);
    set_knobs(inject, ready, admit);
    p_rsp_ready = 20 + $urandom_range(75);
    p_ack_ready = 20 + $urandom_range(75);
    $display("PHASE %s: inject %0d%% ready %0d%% admit %0d%% rsp ready %0d%% ack ready %0d%%",
             label, inject, ready, admit, p_rsp_ready, p_ack_ready);
    generating = 1'b1;
    for (int k = 0; k < cycles; k += 500) begin
      wait_cycles(500);
      p_req_ready = 10 + $urandom_range(90);
      p_wd_ready  = 10 + $urandom_range(90);
      p_admit     = 20 + $urandom_range(80);
      p_rsp_ready = 10 + $urandom_range(90);
      p_ack_ready = 10 + $urandom_range(90);
    end
  endtask

  task automatic clear_counts();
    for (int s = 0; s < SLICES; s++) begin
      delivered[s]       = 0;
      acks_delivered[s]  = 0;
      reqs_delivered[s]  = 0;
      beats_delivered[s] = 0;
    end
  endtask

  // Share of the window in which a slice moved an item, checked against the
  // target when one is given
  task automatic check_rate(string what, int s, longint count, bit checked);
    real pct;
    pct = 100.0 * real'(count) / real'(STALL_WINDOW);
    if (checked) begin
      $display("THROUGHPUT slice %0d, %s: %0.2f%% of cycles (target %0d%%)", s, what, pct,
               THROUGHPUT_TARGET_PCT);
      if (pct < real'(THROUGHPUT_TARGET_PCT))
        fail($sformatf("slice %0d below the throughput target, %s", s, what));
    end else begin
      $display("THROUGHPUT slice %0d, %s: %0.2f%% of cycles", s, what, pct);
    end
  endtask

  task automatic stall_window();
    clear_counts();
    generating = 1'b1;
    wait_cycles(STALL_WARMUP);
    measuring = 1'b1;
    wait_cycles(STALL_WINDOW);
    measuring = 1'b0;
  endtask

  // ===========================================================================
  // Directed error cases
  // ===========================================================================

`define XBAR_PATH u_dut
`include "thb_xbar_backdoor.svh"

  // Records as the crossbar sends them
  always @(posedge clk) begin
    if (rst_n && m_evt_valid) records.push_back(m_evt_data);
  end

  // Record of the interface datasheet's layout
  function automatic logic [EVT_W-1:0] record_of(bit uncorrected, logic [3:0] src,
                                                 logic [39:0] addr, logic [7:0] ram);
    return {ram, addr, src, uncorrected};
  endfunction

  task automatic case_reset();
    reset_cycles = 3;
    first_access = 1'b0;
    wait (rst_n === 1'b0);
    wait (rst_n === 1'b1);
    wait_cycles(4);
    fatal_expected = 1'b0;
    single_beats   = 1'b1;
    records.delete();
  endtask

  task automatic expect_records(string label, logic [EVT_W-1:0] expected);
    if (records.size() != 1) begin
      foreach (records[i]) $display("  record %0d: %h", i, records[i]);
      fail($sformatf("%s: %0d records, expected one", label, records.size()));
    end
    if (records[0] !== expected) begin
      fail($sformatf("%s: record %h, expected %h", label, records[0], expected));
    end
    $display("ERROR CASE %s: packet as expected, one record sev %0d source %0d row or line %h",
             label, expected[`THB_EVT_SEV], expected[`THB_EVT_SRC_MSB:`THB_EVT_SRC_LSB],
             expected[`THB_EVT_ADDR_MSB:`THB_EVT_ADDR_LSB]);
    records.delete();
    error_cases_run++;
  endtask

  // After a fatal record every later packet must leave marked with an error
  task automatic expect_marked_after_fatal(string label, int c, int s);
    fatal_expected = 1'b1;
    inject_op = 3;
    inject_req[c*SLICES+s] = 1;
    inject_rsp[s*CLUSTERS+c] = 1;
    inject_ack[s*CLUSTERS+c] = 1;
    wait_cycles(12);
    drain({label, ", marked packets after the fatal record"});
    if (records.size() != 0) fail($sformatf("%s: records after the fatal one", label));
  endtask

  // Kind 0 single-bit data, 1 single-bit control, 2 double-bit payload,
  // 3 double-bit control
  task automatic wd_case(int kind);
    int c = 2;
    int s = 1;
    int q = c * SLICES + s;
    int word;
    int bit_a;
    int bit_b;
    string label;
    logic [WD_W-1:0] beat;
    case_reset();
    set_knobs(0, 100, 0);
    inject_op = 3;
    inject_req[q] = 3;
    wait_cycles(16);
    word = xbar_wd_newest(c, s);
    if (word < 0 || wd_sent[q].size() != 3) fail("write-data case: third beat not in the RAM");
    beat = wd_sent[q][2];
    case (kind)
      0: begin
        label = "write data, single-bit data";
        xbar_wd_flip(c, word, 300);
      end
      1: begin
        label = "write data, single-bit control";
        xbar_wd_flip(c, word, `THB_XWD_MASK_LSB + 9);
      end
      2: begin
        label = "write data, double-bit payload";
        bit_a = 64 * 5 + 3;
        bit_b = 64 * 5 + 40;
        xbar_wd_flip(c, word, bit_a);
        xbar_wd_flip(c, word, bit_b);
        beat[bit_a] = ~beat[bit_a];
        beat[bit_b] = ~beat[bit_b];
        beat[`THB_XWD_POISON_LSB+5] = 1'b1;
      end
      default: begin
        label = "write data, double-bit control";
        bit_a = `THB_XWD_MASK_LSB + 2;
        bit_b = `THB_XWD_MASK_LSB + 50;
        xbar_wd_flip(c, word, bit_a);
        xbar_wd_flip(c, word, bit_b);
        beat[bit_a] = ~beat[bit_a];
        beat[bit_b] = ~beat[bit_b];
        beat[`THB_XWD_POISON_MSB:`THB_XWD_POISON_LSB] = '1;
      end
    endcase
    wd_sent[q][2] = beat;
    p_admit = 100;
    drain(label);
    expect_records(label, record_of(kind >= 2, (kind == 3) ? `THB_EVT_FATAL : `THB_EVT_TRANSIT,
                                    (40'(c) << 5) | 40'(word), `THB_TRAM_XBAR_WDATA));
    if (kind == 3) expect_marked_after_fatal(label, c, s);
  endtask

  task automatic rsp_case(int kind);
    int s = 2;
    int c = 5;
    int q = s * CLUSTERS + c;
    int word;
    int bit_a;
    int bit_b;
    int last;
    string label;
    logic [RSP_W-1:0] beat;
    case_reset();
    set_knobs(0, 100, 100);
    p_rsp_ready = 0;
    inject_rsp[q] = 6;
    wait_cycles(16);
    word = xbar_rsp_newest(s, c);
    last = exp_rsp[q].size() - 1;
    if (word < 0 || last < 0) fail("response case: last beat not in the RAM");
    beat = exp_rsp[q][last];
    case (kind)
      0: begin
        label = "response data, single-bit data";
        xbar_rsp_flip(s, word, 200);
      end
      1: begin
        label = "response data, single-bit control";
        xbar_rsp_flip(s, word, `THB_XRSP_INDEX_LSB + 1);
      end
      2: begin
        label = "response data, double-bit payload";
        bit_a = 64 * 2 + 7;
        bit_b = 64 * 2 + 8;
        xbar_rsp_flip(s, word, bit_a);
        xbar_rsp_flip(s, word, bit_b);
        beat[bit_a] = ~beat[bit_a];
        beat[bit_b] = ~beat[bit_b];
        beat[`THB_XRSP_ERR] = 1'b1;
        exp_rsp[q][last] = beat;
      end
      default: begin
        // The beat cannot be delivered, so it is dropped and its credit returned
        label = "response data, double-bit control";
        xbar_rsp_flip(s, word, `THB_XRSP_LAST);
        xbar_rsp_flip(s, word, `THB_XRSP_UNIT);
        exp_rsp[q].delete(last);
        exp_rsp_cycle[q].delete(last);
      end
    endcase
    p_rsp_ready = 100;
    drain(label);
    expect_records(label, record_of(kind >= 2, (kind == 3) ? `THB_EVT_FATAL : `THB_EVT_TRANSIT,
                                    (40'(s) << 6) | 40'(word), `THB_TRAM_XBAR_RSP));
    if (kind == 3) expect_marked_after_fatal(label, c, s);
  endtask

  // Kind 0 single-bit, 1 double-bit; every request field is a control field
  task automatic req_case(int kind);
    int c = 3;
    int s = 2;
    int q = c * SLICES + s;
    int slot;
    int last;
    string label;
    logic [REQ_W-1:0] packet;
    logic [39:0] line;
    case_reset();
    set_knobs(0, 100, 0);
    inject_op = 0;
    inject_req[q] = 3;
    wait_cycles(12);
    slot = xbar_req_newest(c, s);
    last = exp_req[q].size() - 1;
    if (slot < 0 || last != 2) fail("request case: third request not queued");
    packet = exp_req[q][last];
    line = {packet[`THB_XREQ_ADDR_MSB:`THB_XREQ_ADDR_LSB+7], 7'h00};
    // The queue's own checker compares the stored word with what was pushed,
    // and Verilator switches assertions off only as a whole
    $assertoff;
    if (kind == 0) begin
      label = "request, single-bit";
      xbar_req_flip(c, s, slot, `THB_XREQ_ADDR_LSB + 20);
    end else begin
      // The request cannot be identified, so it is dropped at the head
      label = "request, double-bit";
      xbar_req_flip(c, s, slot, `THB_XREQ_INDEX_LSB);
      xbar_req_flip(c, s, slot, REQ_W + 2);
      exp_req[q].delete(last);
      exp_req_cycle[q].delete(last);
    end
    p_admit = 100;
    drain(label);
    $asserton;
    expect_records(label, (kind == 0) ?
                   record_of(1'b0, `THB_EVT_TRANSIT, line, `THB_TRAM_XBAR_REQ) :
                   record_of(1'b1, `THB_EVT_FATAL, (40'(s) << 5) | (40'(c) << 2) | 40'(slot),
                             `THB_TRAM_XBAR_REQ));
    if (kind == 1) expect_marked_after_fatal(label, c, s);
  endtask

  task automatic ack_case(int kind);
    int s = 1;
    int c = 6;
    int q = s * CLUSTERS + c;
    int slot;
    int last;
    string label;
    case_reset();
    set_knobs(0, 100, 100);
    p_ack_ready = 0;
    inject_ack[q] = 5;
    wait_cycles(12);
    slot = xbar_ack_newest(s, c);
    last = exp_ack[q].size() - 1;
    if (slot < 0 || last != 4) fail("acknowledgement case: fifth acknowledgement not queued");
    $assertoff;
    if (kind == 0) begin
      label = "acknowledgement, single-bit";
      xbar_ack_flip(s, c, slot, `THB_XACK_UNIT);
    end else begin
      label = "acknowledgement, double-bit";
      xbar_ack_flip(s, c, slot, `THB_XACK_ERR);
      xbar_ack_flip(s, c, slot, `THB_XACK_INDEX_MSB);
      exp_ack[q].delete(last);
      exp_ack_cycle[q].delete(last);
    end
    p_ack_ready = 100;
    drain(label);
    $asserton;
    expect_records(label, record_of(kind == 1, (kind == 1) ? `THB_EVT_FATAL : `THB_EVT_TRANSIT,
                                    (40'(s) << 5) | (40'(c) << 2) | 40'(slot), `THB_TRAM_XBAR_ACK));
    if (kind == 1) expect_marked_after_fatal(label, c, s);
  endtask

  task automatic error_cases();
    for (int kind = 0; kind < 4; kind++) wd_case(kind);
    for (int kind = 0; kind < 4; kind++) rsp_case(kind);
    for (int kind = 0; kind < 2; kind++) req_case(kind);
    for (int kind = 0; kind < 2; kind++) ack_case(kind);
    case_reset();
    single_beats = 1'b0;
    $display("ERROR CASES: %0d passed", error_cases_run);
  endtask

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    cycle           = 0;
    sequence_number = 0;
    generating      = 1'b0;
    directed_go     = 1'b0;
    measuring       = 1'b0;
    unloaded        = 1'b0;
    whole_packets   = 1'b0;
    reads_only      = 1'b0;
    long_writes     = 1'b0;
    single_beats    = 1'b0;
    fatal_expected  = 1'b0;
    inject_op       = 0;
    error_cases_run = 0;
    active_clusters = CLUSTERS;
    active_slices   = SLICES;
    req_lat_min     = 1000;
    rsp_lat_min     = 1000;
    ack_lat_min     = 1000;
    req_lat_max     = 0;
    rsp_lat_max     = 0;
    ack_lat_max     = 0;
    req_lat_sum     = 0;
    rsp_lat_sum     = 0;
    req_lat_count   = 0;
    rsp_lat_count   = 0;
    count_req       = 0;
    count_wd        = 0;
    count_rsp       = 0;
    count_ack       = 0;
    clear_counts();
    clear_state();
    set_knobs(0, 100, 100);
    rst_n        = 1'b0;
    reset_cycles = 6;
    first_access = 1'b1;

    // Reset from random state, then one access per channel in its first cycle
    wait (rst_n === 1'b1);
    unloaded = 1'b1;
    wait_cycles(12);
    drain("after reset");

    // Single transfers on an idle crossbar, every pair once
    for (int c = 0; c < CLUSTERS; c++) begin
      for (int s = 0; s < SLICES; s++) begin
        directed_cluster = c;
        directed_slice   = s;
        directed_go      = 1'b1;
        wait_cycles(8);
      end
    end
    drain("unloaded");
    unloaded = 1'b0;
    $display("LATENCY unloaded request: min %0d max %0d cycles (limit %0d)", req_lat_min,
             req_lat_max, LATENCY_LIMIT);
    $display("LATENCY unloaded response: min %0d max %0d cycles (limit %0d)", rsp_lat_min,
             rsp_lat_max, LATENCY_LIMIT);
    $display("LATENCY unloaded acknowledgement: min %0d max %0d cycles (limit %0d)", ack_lat_min,
             ack_lat_max, LATENCY_LIMIT);
    req_lat_sum   = 0;
    req_lat_count = 0;
    rsp_lat_sum   = 0;
    rsp_lat_count = 0;

    // Random traffic with back-pressure, a reset inside it, and more traffic
    random_phase("random 1", 12000);
    reset_cycles = 3 + $urandom_range(4);
    first_access = 1'b1;
    wait (rst_n === 1'b0);
    wait (rst_n === 1'b1);
    $display("RESET in mid-traffic done at cycle %0d", cycle);
    random_phase("random 2", 12000);
    drain("random");
    $display("LATENCY loaded request: mean %0.2f cycles over %0d requests",
             real'(req_lat_sum) / real'(req_lat_count), req_lat_count);
    $display("LATENCY loaded response: mean %0.2f cycles over %0d beats",
             real'(rsp_lat_sum) / real'(rsp_lat_count), rsp_lat_count);

    // One-cycle resets at random points of random traffic, each followed by
    // checked traffic
    for (int r = 0; r < 4; r++) begin
      random_phase($sformatf("before one-cycle reset %0d", r), 0);
      wait_cycles(200 + $urandom_range(1800));
      reset_cycles = 1;
      first_access = 1'b1;
      wait (rst_n === 1'b0);
      wait (rst_n === 1'b1);
      $display("RESET of one cycle in mid-traffic done at cycle %0d", cycle);
    end
    random_phase("after one-cycle resets", 2000);
    drain("one-cycle resets");

    // Response throughput: every slice offers a beat every cycle
    set_knobs(100, 100, 100);
    whole_packets = 1'b1;
    p_req         = 30;
    p_wd          = 60;
    p_req_ready   = 60;
    p_wd_ready    = 60;
    generating    = 1'b1;
    wait_cycles(THROUGHPUT_WARMUP);
    measuring = 1'b1;
    wait_cycles(THROUGHPUT_WINDOW);
    measuring = 1'b0;
    whole_packets = 1'b0;
    drain("throughput");
    for (int s = 0; s < SLICES; s++) begin
      real pct;
      pct = 100.0 * real'(delivered[s]) / real'(THROUGHPUT_WINDOW);
      $display("THROUGHPUT slice %0d, whole packets: %0.2f%% of cycles (target %0d%%)", s, pct,
               THROUGHPUT_TARGET_PCT);
      if (pct < real'(THROUGHPUT_TARGET_PCT))
        fail($sformatf("slice %0d below the throughput target", s));
    end

    // Again with slices that interleave packets to different clusters
    for (int s = 0; s < SLICES; s++) delivered[s] = 0;
    set_knobs(100, 100, 100);
    p_req      = 0;
    generating = 1'b1;
    wait_cycles(THROUGHPUT_WARMUP);
    measuring = 1'b1;
    wait_cycles(THROUGHPUT_WINDOW);
    measuring = 1'b0;
    drain("interleaved");
    for (int s = 0; s < SLICES; s++) begin
      real pct;
      pct = 100.0 * real'(delivered[s]) / real'(THROUGHPUT_WINDOW);
      $display("THROUGHPUT slice %0d, interleaved packets: %0.2f%% of cycles (target %0d%%)", s,
               pct, THROUGHPUT_TARGET_PCT);
      if (pct < real'(THROUGHPUT_TARGET_PCT))
        fail($sformatf("slice %0d below the throughput target", s));
    end

    // Requests and write data stalled at every slice, while responses and
    // acknowledgements are offered every cycle
    set_knobs(100, 100, 100);
    p_req_ready = 0;
    p_wd_ready  = 0;
    stall_window();
    drain("requests stalled");
    for (int s = 0; s < SLICES; s++) begin
      check_rate("responses, requests stalled", s, delivered[s], 1'b1);
      check_rate("acknowledgements, requests stalled", s, acks_delivered[s], 1'b1);
    end

    // Responses stalled at every cluster, while reads and acknowledgements
    // are offered every cycle
    set_knobs(100, 100, 100);
    p_rsp_ready = 0;
    reads_only  = 1'b1;
    stall_window();
    reads_only = 1'b0;
    drain("responses stalled");
    for (int s = 0; s < SLICES; s++) begin
      check_rate("requests, responses stalled", s, reqs_delivered[s], 1'b1);
      check_rate("acknowledgements, responses stalled", s, acks_delivered[s], 1'b1);
    end

    // Write beats of 256-byte writes from every cluster, for reference
    set_knobs(100, 100, 100);
    p_rsp       = 0;
    p_ack       = 0;
    long_writes = 1'b1;
    stall_window();
    long_writes = 1'b0;
    drain("long writes");
    for (int s = 0; s < SLICES; s++) begin
      check_rate("write beats, 256-byte writes", s, beats_delivered[s], 1'b0);
    end

    // Two slices that drain the same two clusters, whose write-data RAMs
    // then serve two slices at once
    set_knobs(100, 100, 100);
    p_rsp           = 0;
    p_ack           = 0;
    long_writes     = 1'b1;
    active_clusters = 2;
    active_slices   = 2;
    stall_window();
    long_writes     = 1'b0;
    active_clusters = CLUSTERS;
    active_slices   = SLICES;
    drain("shared writes");
    for (int s = 0; s < 2; s++) begin
      check_rate("write beats, two clusters to two slices", s, beats_delivered[s], 1'b0);
    end

    error_cases();

    $display("TRAFFIC requests %0d write beats %0d response beats %0d acknowledgements %0d",
             count_req, count_wd, count_rsp, count_ack);
    $display("TEST PASSED seed %0d", seed);
    $finish;
  end

endmodule
