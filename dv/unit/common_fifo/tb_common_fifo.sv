// =============================================================================
// tb_common_fifo.sv
// Unit test for thb_fifo and thb_fifo_ram
// =============================================================================

// -----------------------------------------------------------------------------
// One FIFO with its own stimulus and queue model
// -----------------------------------------------------------------------------

module tb_common_fifo_lane #(
    parameter bit USE_RAM = 1'b0,
    parameter int WIDTH   = 16,
    parameter int DEPTH   = 4
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic        [1:0] mode,
    output int unsigned       transfers
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic               s_valid;
  logic               s_ready;
  logic [  WIDTH-1:0] s_data;
  logic               m_valid;
  logic               m_ready;
  logic [  WIDTH-1:0] m_data;
  logic [COUNT_W-1:0] count;

  generate
    if (USE_RAM) begin : gen_ram
      thb_fifo_ram #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_dut (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(s_valid),
          .s_ready(s_ready),
          .s_data (s_data),
          .m_valid(m_valid),
          .m_ready(m_ready),
          .m_data (m_data),
          .count  (count)
      );
    end else begin : gen_flop
      thb_fifo #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_dut (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(s_valid),
          .s_ready(s_ready),
          .s_data (s_data),
          .m_valid(m_valid),
          .m_ready(m_ready),
          .m_data (m_data),
          .count  (count)
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  logic        [WIDTH-1:0] model_q   [$];
  logic                    accepted;
  logic                    was_reset;
  int unsigned             push_pct;
  int unsigned             pop_pct;

  always_comb begin
    case (mode)
      2'd0: begin
        push_pct = 50;
        pop_pct  = 50;
      end
      2'd1: begin
        push_pct = 90;
        pop_pct  = 20;
      end
      2'd2: begin
        push_pct = 20;
        pop_pct  = 90;
      end
      default: begin
        push_pct = 100;
        pop_pct  = 100;
      end
    endcase
  end

  // Valid and data hold until accepted, and a push is forced in the first
  // cycle after every reset.
  always @(negedge clk) begin
    if (!rst_n) begin
      s_valid   <= 1'b0;
      s_data    <= '0;
      m_ready   <= 1'b0;
      was_reset <= 1'b1;
    end else begin
      if (!s_valid || accepted) begin
        s_valid <= was_reset || ($urandom_range(99) < push_pct);
        s_data  <= WIDTH'({$urandom, $urandom});
      end
      m_ready   <= ($urandom_range(99) < pop_pct);
      was_reset <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Check against the queue model
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    accepted <= 1'b0;
    if (!rst_n) begin
      model_q.delete();
    end else begin
      if (32'(count) != model_q.size()) begin
        $fatal(1, "%m: count %0d, model %0d", count, model_q.size());
      end
      if (s_ready != (model_q.size() < DEPTH)) begin
        $fatal(1, "%m: s_ready %0b with %0d of %0d", s_ready, model_q.size(), DEPTH);
      end
      if (m_valid != (model_q.size() != 0)) begin
        $fatal(1, "%m: m_valid %0b with %0d entries", m_valid, model_q.size());
      end
      if (m_valid && (m_data != model_q[0])) begin
        $fatal(1, "%m: m_data %h, expected %h", m_data, model_q[0]);
      end

      if (m_valid && m_ready) begin
        void'(model_q.pop_front());
        transfers <= transfers + 1;
      end
      if (s_valid && s_ready) begin
        model_q.push_back(s_data);
        accepted <= 1'b1;
      end
    end
  end

  initial transfers = 0;

endmodule

// -----------------------------------------------------------------------------
// Top
// -----------------------------------------------------------------------------

module tb_common_fifo;

  localparam int RUN_CYCLES = 6000;
  localparam int WATCHDOG_CYCLES = 20000;
  localparam int LANES = 9;
  localparam int MIN_TRANSFERS = 1000;

  logic              clk;
  logic              rst_n;
  logic        [1:0] mode;
  int unsigned       cycle;
  int unsigned       transfers[LANES];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  tb_common_fifo_lane #(
      .USE_RAM(1'b0),
      .DEPTH  (1)
  ) u_flop1 (
      .clk(clk),
      .rst_n(rst_n),
      .mode(mode),
      .transfers(transfers[0])
  );
  tb_common_fifo_lane #(
      .USE_RAM(1'b0),
      .DEPTH  (2)
  ) u_flop2 (
      .clk(clk),
      .rst_n(rst_n),
      .mode(mode),
      .transfers(transfers[1])
  );
  tb_common_fifo_lane #(
      .USE_RAM(1'b0),
      .DEPTH  (4)
  ) u_flop4 (
      .clk(clk),
      .rst_n(rst_n),
      .mode(mode),
      .transfers(transfers[2])
  );
  tb_common_fifo_lane #(
      .USE_RAM(1'b0),
      .DEPTH  (5),
      .WIDTH  (37)
  ) u_flop5 (
      .clk(clk),
      .rst_n(rst_n),
      .mode(mode),
      .transfers(transfers[3])
  );
  tb_common_fifo_lane #(
      .USE_RAM(1'b1),
      .DEPTH  (1)
  ) u_ram1 (
      .clk(clk),
      .rst_n(rst_n),
      .mode(mode),
      .transfers(transfers[4])
  );
  tb_common_fifo_lane #(
      .USE_RAM(1'b1),
      .DEPTH  (2)
  ) u_ram2 (
      .clk(clk),
      .rst_n(rst_n),
      .mode(mode),
      .transfers(transfers[5])
  );
  tb_common_fifo_lane #(
      .USE_RAM(1'b1),
      .DEPTH  (3)
  ) u_ram3 (
      .clk(clk),
      .rst_n(rst_n),
      .mode(mode),
      .transfers(transfers[6])
  );
  tb_common_fifo_lane #(
      .USE_RAM(1'b1),
      .DEPTH  (8),
      .WIDTH  (37)
  ) u_ram8 (
      .clk(clk),
      .rst_n(rst_n),
      .mode(mode),
      .transfers(transfers[7])
  );
  tb_common_fifo_lane #(
      .USE_RAM(1'b1),
      .DEPTH  (16)
  ) u_ram16 (
      .clk(clk),
      .rst_n(rst_n),
      .mode(mode),
      .transfers(transfers[8])
  );

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  task automatic reset_for(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    cycle = 0;
    mode  = 2'd0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int step = 0; step < RUN_CYCLES / 200; step++) begin
      mode = 2'($urandom_range(3));
      repeat (200) @(negedge clk);
      if (step == 9) reset_for(2);
      if (step == 20) reset_for(1);
    end

    for (int lane = 0; lane < LANES; lane++) begin
      if (transfers[lane] < MIN_TRANSFERS) begin
        $fatal(1, "lane %0d moved only %0d words", lane, transfers[lane]);
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
