// =============================================================================
// tb_common_credit.sv
// Unit test for thb_credit_cnt
// =============================================================================

// -----------------------------------------------------------------------------
// One counter with a sender and a receiver model
// -----------------------------------------------------------------------------

module tb_common_credit_lane #(
    parameter int MAX = 4
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic        [1:0] mode,
    output int unsigned       consumed
);

  localparam int COUNT_W = $clog2(MAX + 1);

  logic               consume;
  logic               credit_return;
  logic [COUNT_W-1:0] count;
  logic               available;

  thb_credit_cnt #(
      .MAX(MAX)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .consume      (consume),
      .credit_return(credit_return),
      .count        (count),
      .available    (available)
  );

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  // The receiver holds the credits it has been sent and returns them at random
  int          model_count;
  int unsigned consume_pct;
  int unsigned return_pct;
  logic        was_reset;

  always_comb begin
    case (mode)
      2'd0: begin
        consume_pct = 50;
        return_pct  = 50;
      end
      2'd1: begin
        consume_pct = 95;
        return_pct  = 20;
      end
      2'd2: begin
        consume_pct = 20;
        return_pct  = 95;
      end
      default: begin
        consume_pct = 100;
        return_pct  = 100;
      end
    endcase
  end

  // Consume is forced in the first cycle after every reset
  always @(negedge clk) begin
    if (!rst_n) begin
      consume       <= 1'b0;
      credit_return <= 1'b0;
      was_reset     <= 1'b1;
    end else begin
      consume       <= (model_count > 0) && (was_reset || ($urandom_range(99) < consume_pct));
      credit_return <= (model_count < MAX) && ($urandom_range(99) < return_pct);
      was_reset     <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Check
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      model_count <= MAX;
    end else begin
      if ((32'(count) != model_count) || (available != (model_count > 0))) begin
        $fatal(1, "%m: count %0d available %0b, expected %0d", count, available, model_count);
      end
      model_count <= model_count - int'(consume) + int'(credit_return);
      if (consume) consumed <= consumed + 1;
    end
  end

  initial consumed = 0;

endmodule

// -----------------------------------------------------------------------------
// Top
// -----------------------------------------------------------------------------

module tb_common_credit;

  localparam int RUN_CYCLES = 6000;
  localparam int WATCHDOG_CYCLES = 20000;
  localparam int LANES = 4;
  localparam int MIN_CONSUMED = 500;

  logic              clk;
  logic              rst_n;
  logic        [1:0] mode;
  int unsigned       cycle;
  int unsigned       consumed[LANES];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  tb_common_credit_lane #(
      .MAX(1)
  ) u_max1 (
      .clk(clk),
      .rst_n(rst_n),
      .mode(mode),
      .consumed(consumed[0])
  );
  tb_common_credit_lane #(
      .MAX(2)
  ) u_max2 (
      .clk(clk),
      .rst_n(rst_n),
      .mode(mode),
      .consumed(consumed[1])
  );
  tb_common_credit_lane #(
      .MAX(6)
  ) u_max6 (
      .clk(clk),
      .rst_n(rst_n),
      .mode(mode),
      .consumed(consumed[2])
  );
  tb_common_credit_lane #(
      .MAX(16)
  ) u_max16 (
      .clk(clk),
      .rst_n(rst_n),
      .mode(mode),
      .consumed(consumed[3])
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
      if (consumed[lane] < MIN_CONSUMED) begin
        $fatal(1, "lane %0d consumed only %0d credits", lane, consumed[lane]);
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
