// =============================================================================
// tb_gate_macros.sv
// RAM wrappers on the macro models against an array
// =============================================================================

module tb_gate_macros;

  localparam int CYCLES = 4000;

  logic clk = 1'b0;
  int   errors = 0;
  int   reads = 0;

  always #1 clk = ~clk;

  // ===========================================================================
  // Single-port wrappers, one per fakeram kind
  // ===========================================================================

  // Two rows of two 2048x39 columns, one row of two 256x32 columns and one
  // row of two 128x64 columns
  localparam int SP_COUNT = 3;

  for (genvar ram = 0; ram < SP_COUNT; ram++) begin : g_sp
    localparam int WIDTH = (ram == 2) ? 70 : 40;
    localparam int DEPTH = (ram == 0) ? 4096 : (ram == 1) ? 256 : 128;
    localparam int ADDR_W = $clog2(DEPTH);

    logic              en = 1'b0;
    logic              we = 1'b0;
    logic [ADDR_W-1:0] addr = '0;
    logic [ WIDTH-1:0] wdata = '0;
    logic [ WIDTH-1:0] rdata;
    logic [ WIDTH-1:0] model         [DEPTH];
    logic [ WIDTH-1:0] expected;
    logic              primed = 1'b0;

    thb_ram_sp #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

    // Every word written once, then random reads and writes
    initial begin
      for (int word = 0; word < DEPTH; word++) begin
        @(negedge clk);
        en = 1'b1;
        we = 1'b1;
        addr = ADDR_W'(word);
        wdata = WIDTH'({$random, $random, $random});
      end
      for (int cycle = 0; cycle < CYCLES; cycle++) begin
        @(negedge clk);
        en = ($random % 4) != 0;
        we = ($random % 3) == 0;
        addr = ADDR_W'($random);
        wdata = WIDTH'({$random, $random, $random});
      end
      @(negedge clk);
      en = 1'b0;
    end

    // Reference, with rdata held between reads
    always @(posedge clk) begin
      if (primed && rdata !== expected) begin
        $display("GATE_MACRO_ERROR sp %0d read %h expected %h", ram, rdata, expected);
        errors = errors + 1;
      end
      if (en && we) begin
        model[addr] <= wdata;
      end
      if (en && !we) begin
        expected <= model[addr];
        primed   <= 1'b1;
        reads = reads + 1;
      end
    end
  end

  // ===========================================================================
  // One-read one-write wrappers, one per fakeregfile kind
  // ===========================================================================

  // Two rows of two 128x64 columns, one row of two 64x64 columns and one row
  // of four 32x46 columns
  localparam int DP_COUNT = 3;

  for (genvar ram = 0; ram < DP_COUNT; ram++) begin : g_dp
    localparam int WIDTH = (ram == 2) ? 140 : 70;
    localparam int DEPTH = (ram == 0) ? 256 : (ram == 1) ? 64 : 32;
    localparam int ADDR_W = $clog2(DEPTH);

    logic              wr_en = 1'b0;
    logic [ADDR_W-1:0] wr_addr = '0;
    logic [ WIDTH-1:0] wr_data = '0;
    logic              rd_en = 1'b0;
    logic [ADDR_W-1:0] rd_addr = '0;
    logic [ WIDTH-1:0] rd_data;
    logic [ WIDTH-1:0] model         [DEPTH];
    logic [ WIDTH-1:0] expected;
    logic              primed = 1'b0;

    thb_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );

    initial begin
      for (int word = 0; word < DEPTH; word++) begin
        @(negedge clk);
        wr_en   = 1'b1;
        wr_addr = ADDR_W'(word);
        wr_data = WIDTH'({$random, $random, $random, $random, $random});
      end
      for (int cycle = 0; cycle < CYCLES; cycle++) begin
        @(negedge clk);
        wr_en   = ($random % 2) == 0;
        wr_addr = ADDR_W'($random);
        wr_data = WIDTH'({$random, $random, $random, $random, $random});
        rd_en   = ($random % 3) != 0;
        rd_addr = ($random % 4) == 0 ? wr_addr : ADDR_W'($random);
      end
      @(negedge clk);
      wr_en = 1'b0;
      rd_en = 1'b0;
    end

    // Reference, old data on a same-address write
    always @(posedge clk) begin
      if (primed && rd_data !== expected) begin
        $display("GATE_MACRO_ERROR dp %0d read %h expected %h", ram, rd_data, expected);
        errors = errors + 1;
      end
      if (wr_en) begin
        model[wr_addr] <= wr_data;
      end
      if (rd_en) begin
        expected <= model[rd_addr];
        primed   <= 1'b1;
        reads = reads + 1;
      end
    end
  end

  initial begin
    repeat (4096 + CYCLES + 8) @(posedge clk);
    $display("GATE_MACRO_RESULT reads %0d errors %0d", reads, errors);
    $finish;
  end

endmodule
