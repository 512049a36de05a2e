// =============================================================================
// tb_common_arb.sv
// Unit test for thb_rr_arb and thb_prio_enc
// =============================================================================

// -----------------------------------------------------------------------------
// One arbiter with its own stimulus and pointer model
// -----------------------------------------------------------------------------

module tb_common_arb_lane #(
    parameter int N = 4
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic        [1:0] mode,
    output int unsigned       grants
);

  localparam int INDEX_W = (N > 1) ? $clog2(N) : 1;

  logic [      N-1:0] req;
  logic               advance;
  logic [      N-1:0] grant;
  logic [INDEX_W-1:0] grant_index;
  logic               grant_valid;

  thb_rr_arb #(
      .N(N)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .advance    (advance),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  int unsigned req_pct;

  always_comb begin
    case (mode)
      2'd0:    req_pct = 30;
      2'd1:    req_pct = 70;
      2'd2:    req_pct = 100;
      default: req_pct = 10;
    endcase
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      req     <= '0;
      advance <= 1'b0;
    end else begin
      for (int i = 0; i < N; i++) begin
        req[i] <= ($urandom_range(99) < req_pct);
      end
      advance <= ($urandom_range(99) < 60);
    end
  end

  // ---------------------------------------------------------------------------
  // Pointer model
  // ---------------------------------------------------------------------------

  int unsigned pointer;
  int          expected_index;

  always_comb begin
    expected_index = -1;
    for (int k = N - 1; k >= 0; k--) begin
      if (req[(pointer+k)%N]) expected_index = (pointer + k) % N;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pointer <= 0;
    end else begin
      if (grant_valid != (expected_index >= 0)) begin
        $fatal(1, "%m: req %b grant_valid %0b", req, grant_valid);
      end
      if (expected_index >= 0) begin
        if ((32'(grant_index) != expected_index) || (grant != N'(1) << expected_index)) begin
          $fatal(1, "%m: req %b pointer %0d grant %b index %0d, expected %0d", req, pointer, grant,
                 grant_index, expected_index);
        end
        if (advance) begin
          pointer <= (expected_index + 1) % N;
          grants  <= grants + 1;
        end
      end else if (grant != '0) begin
        $fatal(1, "%m: grant %b with no request", grant);
      end
    end
  end

  initial grants = 0;

endmodule

// -----------------------------------------------------------------------------
// Priority encoder against a reference scan
// -----------------------------------------------------------------------------

module tb_common_arb_enc #(
    parameter int N = 7
) (
    input logic clk
);

  localparam int INDEX_W = (N > 1) ? $clog2(N) : 1;

  logic [      N-1:0] in;
  logic [INDEX_W-1:0] index;
  logic               found;

  thb_prio_enc #(
      .N(N)
  ) u_dut (
      .in   (in),
      .index(index),
      .found(found)
  );

  // Sparse inputs to reach the high bits
  always @(negedge clk) begin
    for (int i = 0; i < N; i++) begin
      in[i] <= ($urandom_range(N - 1) == 0);
    end
  end

  always @(posedge clk) begin
    int expected;
    expected = -1;
    for (int i = 0; i < N; i++) begin
      if (in[i] && (expected < 0)) expected = i;
    end
    if ((found != (expected >= 0)) || ((expected >= 0) && (32'(index) != expected))) begin
      $fatal(1, "%m: in %b index %0d found %0b, expected %0d", in, index, found, expected);
    end
  end

endmodule

// -----------------------------------------------------------------------------
// Top
// -----------------------------------------------------------------------------

module tb_common_arb;

  localparam int RUN_CYCLES = 6000;
  localparam int WATCHDOG_CYCLES = 20000;
  localparam int LANES = 5;
  localparam int MIN_GRANTS = 500;

  logic              clk;
  logic              rst_n;
  logic        [1:0] mode;
  int unsigned       cycle;
  int unsigned       grants[LANES];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  tb_common_arb_lane #(
      .N(1)
  ) u_arb1 (
      .clk(clk),
      .rst_n(rst_n),
      .mode(mode),
      .grants(grants[0])
  );
  tb_common_arb_lane #(
      .N(2)
  ) u_arb2 (
      .clk(clk),
      .rst_n(rst_n),
      .mode(mode),
      .grants(grants[1])
  );
  tb_common_arb_lane #(
      .N(3)
  ) u_arb3 (
      .clk(clk),
      .rst_n(rst_n),
      .mode(mode),
      .grants(grants[2])
  );
  tb_common_arb_lane #(
      .N(4)
  ) u_arb4 (
      .clk(clk),
      .rst_n(rst_n),
      .mode(mode),
      .grants(grants[3])
  );
  tb_common_arb_lane #(
      .N(8)
  ) u_arb8 (
      .clk(clk),
      .rst_n(rst_n),
      .mode(mode),
      .grants(grants[4])
  );

  tb_common_arb_enc #(.N(1)) u_enc1 (.clk(clk));
  tb_common_arb_enc #(.N(7)) u_enc7 (.clk(clk));
  tb_common_arb_enc #(.N(16)) u_enc16 (.clk(clk));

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
      if (grants[lane] < MIN_GRANTS) begin
        $fatal(1, "lane %0d made only %0d grants", lane, grants[lane]);
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
