// =============================================================================
// thb_xbar_shared_queue_chk.sv
// Bound checker for thb_xbar_shared_queue
// =============================================================================

module thb_xbar_shared_queue_chk #(
    parameter int WIDTH    = 524,
    parameter int QUEUES   = 8,
    parameter int DEPTH    = 8,
    parameter int ONE_POP  = 1,
    parameter int HOLD     = 0,
    parameter int QUEUE_W  = 3,
    parameter int SLOT_W   = 3,
    parameter int STORED_W = 4,
    parameter int ADDR_W   = 6
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_valid,
    input logic [        QUEUE_W-1:0] s_queue,
    input logic [          WIDTH-1:0] s_data,
    input logic [         QUEUES-1:0] pop,
    input logic [         QUEUES-1:0] head_valid,
    input logic [   QUEUES*WIDTH-1:0] head_data,
    input logic [         QUEUES-1:0] stage_valid_reg,
    input logic [         QUEUES-1:0] fetch_reg,
    input logic [         QUEUES-1:0] read_grant,
    input logic [         QUEUES-1:0] read_commit,
    input logic [         QUEUES-1:0] bypass,
    input logic [QUEUES*STORED_W-1:0] stored_reg,
    input logic                       ram_wr_en,
    input logic [         ADDR_W-1:0] ram_wr_addr,
    input logic                       read_valid,
    input logic [         ADDR_W-1:0] ram_rd_addr,
    input logic                       ecc_payload,
    input logic                       ecc_control
);

  // An uncorrectable word no longer matches the model, so the checks of
  // head contents stop at the first one until the next reset
  logic damaged_reg;

  always @(posedge clk) begin
    if (!rst_n) damaged_reg <= 1'b0;
    else if (ecc_payload || ecc_control) damaged_reg <= 1'b1;
  end

  wire damaged = damaged_reg || ecc_payload || ecc_control;

  localparam int WORDS = QUEUES * (1 << SLOT_W);

  // ---------------------------------------------------------------------------
  // Models
  // ---------------------------------------------------------------------------

  // Every word pushed into each queue, and the RAM words that hold one
  logic [WIDTH-1:0] model     [QUEUES] [$];
  bit               written   [ WORDS];

  // Copies of the models as they stand in the sampled cycle
  bit               head_ok   [QUEUES];
  logic [WIDTH-1:0] head_model[QUEUES];
  int               occupancy [QUEUES];
  bit               word_live [ WORDS];

  function automatic bit stored_empty(int q);
    return stored_reg[q*STORED_W+:STORED_W] == '0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < QUEUES; q++) begin
        model[q].delete();
      end
      for (int w = 0; w < WORDS; w++) begin
        written[w] = 1'b0;
      end
    end else begin
      for (int q = 0; q < QUEUES; q++) begin
        if (pop[q] && (model[q].size() != 0)) begin
          void'(model[q].pop_front());
        end
      end
      if (s_valid) begin
        model[int'(s_queue)].push_back(s_data);
      end
      if (read_commit != '0) begin
        written[int'(ram_rd_addr)] = 1'b0;
      end
      if (ram_wr_en) begin
        written[int'(ram_wr_addr)] = 1'b1;
      end
    end

    // Snapshots of the state after this edge
    for (int q = 0; q < QUEUES; q++) begin
      head_ok[q]    <= (model[q].size() != 0);
      head_model[q] <= (model[q].size() != 0) ? model[q][0] : '0;
      occupancy[q]  <= model[q].size();
    end
    for (int w = 0; w < WORDS; w++) begin
      word_live[w] <= written[w];
    end
  end

  // ---------------------------------------------------------------------------
  // Order, loss and duplication
  // ---------------------------------------------------------------------------

  genvar gq;
  generate
    for (gq = 0; gq < QUEUES; gq++) begin : gen_queue
      // A head leaves only when it is valid, and it is the oldest word pushed
      a_pop_valid :
      assert property (@(posedge clk) disable iff (!rst_n) pop[gq] |-> head_valid[gq]);

      a_head_in_order :
      assert property (@(posedge clk) disable iff (!rst_n || damaged)
          head_valid[gq] |-> (head_ok[gq] && (head_data[gq*WIDTH+:WIDTH] == head_model[gq])));

      // A valid head is never hidden while the queue holds a word, unless
      // its refill lost the read port to another queue
      a_head_shown :
      assert property (@(posedge clk) disable iff (!rst_n)
          (head_ok[gq] && !head_valid[gq]) |-> (ONE_POP == 0) && !stored_empty(gq));

      // The head register and a read in flight never hold a word at once
      a_head_single :
      assert property (@(posedge clk) disable iff (!rst_n) !(stage_valid_reg[gq] && fetch_reg[gq]));

      // ---------------------------------------------------------------------
      // Partition bounds
      // ---------------------------------------------------------------------

      // No queue holds more than its credits, and its RAM partition never
      // holds more than the depth less the head. With the read port held
      // for a packet, a queue waiting for the port can store all its words.
      a_queue_bound :
      assert property (@(posedge clk) disable iff (!rst_n) occupancy[gq] <= DEPTH);

      a_partition_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          32'(stored_reg[gq*STORED_W+:STORED_W]) <= ((HOLD != 0) ? DEPTH : DEPTH - 1));

      a_partition_fill :
      assert property (@(posedge clk) disable iff (!rst_n)
          32'(stored_reg[gq*STORED_W+:STORED_W]) + 32'(stage_valid_reg[gq]) + 32'(fetch_reg[gq])
          == occupancy[gq]);

      // A bypass goes only into a free head of a queue with no word stored
      a_bypass_empty :
      assert property (@(posedge clk) disable iff (!rst_n)
          bypass[gq] |-> (stored_empty(gq) && (!head_valid[gq] || pop[gq])));
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // RAM ports
  // ---------------------------------------------------------------------------

  // Writes land in the partition of their queue, on a free word
  a_write_partition :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_wr_en |-> (ram_wr_addr[ADDR_W-1:SLOT_W] == s_queue));

  a_write_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_wr_en |-> !word_live[int'(ram_wr_addr)]);

  // Every read returns a written word of the queue it refills
  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid |-> word_live[int'(ram_rd_addr)]);

  a_read_partition :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid |-> read_grant[int'(ram_rd_addr[ADDR_W-1:SLOT_W])]);

  a_read_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(read_grant) && (read_valid == (read_grant != '0)));

  // A read refills only its own queue's head, and only a free one
  a_commit_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((read_commit & ~read_grant) == '0) && ((read_commit & head_valid & ~pop) == '0));

  a_ports_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ram_wr_en && read_valid) |-> (ram_wr_addr != ram_rd_addr));

  // A push goes either to the head or to the RAM
  a_push_routed :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_valid == (ram_wr_en || (bypass != '0)));

  generate
    if (ONE_POP != 0) begin : gen_one_pop
      a_pop_onehot :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pop));
    end
  endgenerate

endmodule

bind thb_xbar_shared_queue thb_xbar_shared_queue_chk #(
    .WIDTH   (WIDTH),
    .QUEUES  (QUEUES),
    .DEPTH   (DEPTH),
    .ONE_POP (ONE_POP),
    .HOLD    (HOLD),
    .QUEUE_W (QUEUE_W),
    .SLOT_W  (SLOT_W),
    .STORED_W(STORED_W),
    .ADDR_W  (ADDR_W)
) u_thb_xbar_shared_queue_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_valid        (s_valid),
    .s_queue        (s_queue),
    .s_data         (s_data),
    .pop            (pop),
    .head_valid     (head_valid),
    .head_data      (head_data),
    .stage_valid_reg(stage_valid_reg),
    .fetch_reg      (fetch_reg),
    .read_grant     (read_grant),
    .read_commit    (read_commit),
    .bypass         (bypass),
    .stored_reg     (stored_reg),
    .ram_wr_en      (ram_wr_en),
    .ram_wr_addr    (ram_wr_addr),
    .read_valid     (read_valid),
    .ram_rd_addr    (ram_rd_addr),
    .ecc_payload    (ecc_payload),
    .ecc_control    (ecc_control)
);
