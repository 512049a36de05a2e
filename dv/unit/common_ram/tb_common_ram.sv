// =============================================================================
// tb_common_ram.sv
// Unit test for thb_ram_sp and thb_ram_1r1w
// =============================================================================

module tb_common_ram;

  localparam int RUN_CYCLES = 8000;
  localparam int WATCHDOG_CYCLES = 20000;

  localparam int SP_WIDTH = 40;
  localparam int SP_DEPTH = 48;
  localparam int SP_ADDR_W = $clog2(SP_DEPTH);
  localparam int DP_WIDTH = 24;
  localparam int DP_DEPTH = 20;
  localparam int DP_ADDR_W = $clog2(DP_DEPTH);

  logic        clk;
  int unsigned cycle;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // ---------------------------------------------------------------------------
  // Devices
  // ---------------------------------------------------------------------------

  logic                 sp_en;
  logic                 sp_we;
  logic [SP_ADDR_W-1:0] sp_addr;
  logic [ SP_WIDTH-1:0] sp_wdata;
  logic [ SP_WIDTH-1:0] sp_rdata;

  thb_ram_sp #(
      .WIDTH(SP_WIDTH),
      .DEPTH(SP_DEPTH)
  ) u_sp (
      .clk  (clk),
      .en   (sp_en),
      .we   (sp_we),
      .addr (sp_addr),
      .wdata(sp_wdata),
      .rdata(sp_rdata)
  );

  logic                 dp_wr_en;
  logic [DP_ADDR_W-1:0] dp_wr_addr;
  logic [ DP_WIDTH-1:0] dp_wr_data;
  logic                 dp_rd_en;
  logic [DP_ADDR_W-1:0] dp_rd_addr;
  logic [ DP_WIDTH-1:0] dp_rd_data;

  thb_ram_1r1w #(
      .WIDTH(DP_WIDTH),
      .DEPTH(DP_DEPTH)
  ) u_dp (
      .clk    (clk),
      .wr_en  (dp_wr_en),
      .wr_addr(dp_wr_addr),
      .wr_data(dp_wr_data),
      .rd_en  (dp_rd_en),
      .rd_addr(dp_rd_addr),
      .rd_data(dp_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Models
  // ---------------------------------------------------------------------------

  logic        [SP_WIDTH-1:0] sp_model      [SP_DEPTH];
  logic        [SP_WIDTH-1:0] sp_expected;
  logic                       sp_known;
  logic        [DP_WIDTH-1:0] dp_model      [DP_DEPTH];
  logic        [DP_WIDTH-1:0] dp_expected;
  logic                       dp_known;
  int unsigned                sp_reads;
  int unsigned                dp_reads;
  int unsigned                dp_collisions;

  always @(posedge clk) begin
    if (sp_known && (sp_rdata != sp_expected)) begin
      $fatal(1, "sp: rdata %h, expected %h", sp_rdata, sp_expected);
    end
    if (dp_known && (dp_rd_data != dp_expected)) begin
      $fatal(1, "1r1w: rd_data %h, expected %h", dp_rd_data, dp_expected);
    end

    // Reads see the array from before this edge
    if (sp_en && !sp_we) begin
      sp_expected <= sp_model[sp_addr];
      sp_known    <= 1'b1;
      sp_reads    <= sp_reads + 1;
    end
    if (sp_en && sp_we) sp_model[sp_addr] <= sp_wdata;

    if (dp_rd_en) begin
      dp_expected <= dp_model[dp_rd_addr];
      dp_known    <= 1'b1;
      dp_reads    <= dp_reads + 1;
      if (dp_wr_en && (dp_wr_addr == dp_rd_addr)) dp_collisions <= dp_collisions + 1;
    end
    if (dp_wr_en) dp_model[dp_wr_addr] <= dp_wr_data;
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  task automatic drive_random();
    sp_en      <= ($urandom_range(99) < 70);
    sp_we      <= ($urandom_range(99) < 40);
    sp_addr    <= SP_ADDR_W'($urandom_range(SP_DEPTH - 1));
    sp_wdata   <= SP_WIDTH'({$urandom, $urandom});
    dp_wr_en   <= ($urandom_range(99) < 50);
    dp_wr_addr <= DP_ADDR_W'($urandom_range(DP_DEPTH - 1));
    dp_wr_data <= DP_WIDTH'($urandom);
    dp_rd_en   <= ($urandom_range(99) < 60);
    dp_rd_addr <= DP_ADDR_W'($urandom_range(DP_DEPTH - 1));
  endtask

  // Same-address read and write in one cycle
  task automatic drive_collision();
    drive_random();
    dp_wr_en   <= 1'b1;
    dp_rd_en   <= 1'b1;
    dp_rd_addr <= dp_wr_addr;
    dp_wr_addr <= dp_wr_addr;
  endtask

  // Backdoor bit flip in both the array and the model
  task automatic flip_bits();
    int sp_index;
    int sp_bit;
    int dp_index;
    int dp_bit;
    sp_index = $urandom_range(SP_DEPTH - 1);
    sp_bit = $urandom_range(SP_WIDTH - 1);
    dp_index = $urandom_range(DP_DEPTH - 1);
    dp_bit = $urandom_range(DP_WIDTH - 1);
    u_sp.mem_reg[sp_index][sp_bit] = ~u_sp.mem_reg[sp_index][sp_bit];
    sp_model[sp_index][sp_bit] = ~sp_model[sp_index][sp_bit];
    u_dp.mem_reg[dp_index][dp_bit] = ~u_dp.mem_reg[dp_index][dp_bit];
    dp_model[dp_index][dp_bit] = ~dp_model[dp_index][dp_bit];
  endtask

  initial begin
    cycle         = 0;
    sp_known      = 1'b0;
    dp_known      = 1'b0;
    sp_reads      = 0;
    dp_reads      = 0;
    dp_collisions = 0;
    sp_en         = 1'b0;
    sp_we         = 1'b0;
    sp_addr       = '0;
    sp_wdata      = '0;
    dp_wr_en      = 1'b0;
    dp_wr_addr    = '0;
    dp_wr_data    = '0;
    dp_rd_en      = 1'b0;
    dp_rd_addr    = '0;

    // Backdoor preload
    @(negedge clk);
    for (int i = 0; i < SP_DEPTH; i++) begin
      sp_model[i] = SP_WIDTH'({$urandom, $urandom});
      u_sp.mem_reg[i] = sp_model[i];
    end
    for (int i = 0; i < DP_DEPTH; i++) begin
      dp_model[i] = DP_WIDTH'($urandom);
      u_dp.mem_reg[i] = dp_model[i];
    end

    for (int step = 0; step < RUN_CYCLES; step++) begin
      @(negedge clk);
      if ((step % 97) == 0) flip_bits();
      if ($urandom_range(99) < 10) begin
        drive_collision();
      end else begin
        drive_random();
      end
    end
    @(negedge clk);
    sp_en    <= 1'b0;
    dp_wr_en <= 1'b0;
    dp_rd_en <= 1'b0;
    repeat (2) @(negedge clk);

    if ((sp_reads < 1000) || (dp_reads < 1000) || (dp_collisions < 100)) begin
      $fatal(1, "too little traffic: %0d %0d %0d", sp_reads, dp_reads, dp_collisions);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
