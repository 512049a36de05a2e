// =============================================================================
// tb_common_secded.sv
// Unit test for thb_secded_enc, thb_secded_dec and thb_parity
// =============================================================================

// -----------------------------------------------------------------------------
// One code width with a reference Hsiao code
// -----------------------------------------------------------------------------

module tb_common_secded_lane #(
    parameter int DATA_W  = 64,
    parameter int CHECK_W = 8,
    parameter int WORDS   = 4
) (
    input  logic clk,
    output logic done
);

  localparam int CODE_W = DATA_W + CHECK_W;

  logic [ DATA_W-1:0] enc_data;
  logic [CHECK_W-1:0] enc_check;
  logic [ DATA_W-1:0] dec_data;
  logic [CHECK_W-1:0] dec_check;
  logic [ DATA_W-1:0] data_out;
  logic [CHECK_W-1:0] check_out;
  logic [CHECK_W-1:0] syndrome;
  logic               err_single;
  logic               err_double;

  thb_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_enc (
      .data (enc_data),
      .check(enc_check)
  );

  thb_secded_dec #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_dec (
      .data      (dec_data),
      .check     (dec_check),
      .data_out  (data_out),
      .check_out (check_out),
      .syndrome  (syndrome),
      .err_single(err_single),
      .err_double(err_double)
  );

  // ---------------------------------------------------------------------------
  // Reference code
  // ---------------------------------------------------------------------------

  // Column of every code bit: data bits first, then check bits
  logic [CHECK_W-1:0] column[CODE_W];

  function automatic void build_columns();
    int next;
    next = 0;
    for (int weight = 3; weight <= CHECK_W; weight += 2) begin
      for (int value = 0; value < (1 << CHECK_W); value++) begin
        if (($countones(value) == weight) && (next < DATA_W)) begin
          column[next] = CHECK_W'(value);
          next++;
        end
      end
    end
    if (next != DATA_W) $fatal(1, "%m: only %0d columns", next);
    for (int j = 0; j < CHECK_W; j++) column[DATA_W+j] = CHECK_W'(1) << j;
  endfunction

  function automatic logic [CHECK_W-1:0] reference_check(input logic [DATA_W-1:0] data);
    reference_check = '0;
    for (int i = 0; i < DATA_W; i++) begin
      if (data[i]) reference_check ^= column[i];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------

  task automatic apply(input logic [CODE_W-1:0] codeword);
    dec_data  = codeword[DATA_W-1:0];
    dec_check = codeword[CODE_W-1:DATA_W];
    @(posedge clk);
  endtask

  task automatic run_word(input logic [DATA_W-1:0] data);
    logic [CHECK_W-1:0] check;
    logic [ CODE_W-1:0] codeword;
    logic [ CODE_W-1:0] flipped;

    check = reference_check(data);
    codeword = {check, data};
    enc_data = data;
    apply(codeword);
    if (enc_check != check) begin
      $fatal(1, "%m: data %h check %h, expected %h", data, enc_check, check);
    end
    if (err_single || err_double || (syndrome != '0) || (data_out != data)
        || (check_out != check)) begin
      $fatal(1, "%m: clean word %h flagged, syndrome %h", data, syndrome);
    end

    // Every single flip is corrected
    for (int p = 0; p < CODE_W; p++) begin
      flipped = codeword ^ (CODE_W'(1) << p);
      apply(flipped);
      if (!err_single || err_double || (syndrome != column[p]) || (data_out != data)
          || (check_out != check)) begin
        $fatal(1, "%m: data %h bit %0d single %0b double %0b syndrome %h out %h", data, p,
               err_single, err_double, syndrome, data_out);
      end
    end

    // Every double flip is detected
    for (int p = 0; p < CODE_W; p++) begin
      for (int q = p + 1; q < CODE_W; q++) begin
        flipped = codeword ^ (CODE_W'(1) << p) ^ (CODE_W'(1) << q);
        apply(flipped);
        if (err_single || !err_double || (syndrome != (column[p] ^ column[q]))) begin
          $fatal(1, "%m: data %h bits %0d %0d single %0b double %0b syndrome %h", data, p, q,
                 err_single, err_double, syndrome);
        end
      end
    end
  endtask

  initial begin
    done = 1'b0;
    enc_data = '0;
    dec_data = '0;
    dec_check = '0;
    build_columns();
    run_word('0);
    run_word('1);
    for (int w = 0; w < WORDS; w++) begin
      run_word(DATA_W'({$urandom, $urandom, $urandom, $urandom}));
    end
    done = 1'b1;
  end

endmodule

// -----------------------------------------------------------------------------
// Top
// -----------------------------------------------------------------------------

module tb_common_secded;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int LANES = 5;
  localparam int PARITY_W = 13;

  logic                    clk;
  int unsigned             cycle;
  logic        [LANES-1:0] done;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  tb_common_secded_lane #(
      .DATA_W (64),
      .CHECK_W(8),
      .WORDS  (6)
  ) u_w64 (
      .clk (clk),
      .done(done[0])
  );
  tb_common_secded_lane #(
      .DATA_W (45),
      .CHECK_W(7),
      .WORDS  (6)
  ) u_w45 (
      .clk (clk),
      .done(done[1])
  );
  tb_common_secded_lane #(
      .DATA_W (26),
      .CHECK_W(6),
      .WORDS  (6)
  ) u_w26 (
      .clk (clk),
      .done(done[2])
  );
  tb_common_secded_lane #(
      .DATA_W (8),
      .CHECK_W(5),
      .WORDS  (6)
  ) u_w8 (
      .clk (clk),
      .done(done[3])
  );
  tb_common_secded_lane #(
      .DATA_W (128),
      .CHECK_W(9),
      .WORDS  (2)
  ) u_w128 (
      .clk (clk),
      .done(done[4])
  );

  // ---------------------------------------------------------------------------
  // Parity
  // ---------------------------------------------------------------------------

  logic [PARITY_W-1:0] parity_data;
  logic                parity;

  thb_parity #(
      .WIDTH(PARITY_W)
  ) u_parity (
      .data  (parity_data),
      .parity(parity)
  );

  initial begin
    parity_data = '0;
    for (int i = 0; i < 1000; i++) begin
      parity_data = PARITY_W'($urandom);
      @(posedge clk);
      if (parity != ($countones(parity_data) % 2 == 1)) begin
        $fatal(1, "parity of %b is %0b", parity_data, parity);
      end
    end
    wait (&done);
    $display("TEST PASSED");
    $finish;
  end

endmodule
