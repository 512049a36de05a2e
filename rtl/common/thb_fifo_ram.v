// =============================================================================
// thb_fifo_ram.v
// RAM-based first-word fall-through FIFO
// =============================================================================

module thb_fifo_ram #(
    parameter WIDTH   = 8,
    parameter DEPTH   = 16,
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               s_valid,
    output wire               s_ready,
    input  wire [  WIDTH-1:0] s_data,
    output wire               m_valid,
    input  wire               m_ready,
    output wire [  WIDTH-1:0] m_data,
    output wire [COUNT_W-1:0] count
);

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [ADDR_W-1:0] LAST_ADDR = LAST_INDEX[ADDR_W-1:0];
  localparam integer DEPTH_VALUE = DEPTH;
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH_VALUE[COUNT_W-1:0];
  localparam STAGE_W = 2;

  // Head stage of two registers, fed by bypass or RAM read
  reg  [  WIDTH-1:0] stage0_reg;
  reg  [  WIDTH-1:0] stage1_reg;
  reg  [STAGE_W-1:0] stage_count_reg;
  reg                fetch_reg;
  reg  [  WIDTH-1:0] stage0_next;
  reg  [  WIDTH-1:0] stage1_next;
  reg  [STAGE_W-1:0] stage_count_next;

  // RAM pointers and totals
  reg  [ ADDR_W-1:0] wr_addr_reg;
  reg  [ ADDR_W-1:0] rd_addr_reg;
  reg  [COUNT_W-1:0] ram_count_reg;
  reg  [COUNT_W-1:0] count_reg;

  wire               push;
  wire               pop;
  wire [STAGE_W-1:0] head_count;
  wire [STAGE_W-1:0] head_left;
  wire               ram_empty;
  wire               bypass;
  wire               ram_wr_en;
  wire               ram_rd_en;
  wire [  WIDTH-1:0] ram_rd_data;

  // Handshake
  assign head_count = stage_count_reg + fetch_reg;
  assign s_ready = (count_reg != FULL_COUNT);
  assign m_valid = (head_count != {STAGE_W{1'b0}});
  assign m_data = (stage_count_reg != {STAGE_W{1'b0}}) ? stage0_reg : ram_rd_data;
  assign push = s_valid && s_ready;
  assign pop = m_valid && m_ready;
  assign count = count_reg;

  // Route the push and refill the head
  assign head_left = head_count - pop;
  assign ram_empty = (ram_count_reg == {COUNT_W{1'b0}});
  assign bypass = push && ram_empty && (head_left != 2'd2);
  assign ram_wr_en = push && !bypass;
  assign ram_rd_en = !ram_empty && (head_left != 2'd2);

  // Head stage update
  always @(*) begin
    stage0_next = (stage_count_reg != 2'd0) ? stage0_reg : ram_rd_data;
    stage1_next = (stage_count_reg == 2'd2) ? stage1_reg : ram_rd_data;
    stage_count_next = head_count;
    if (pop) begin
      stage0_next = stage1_next;
      stage_count_next = stage_count_next - 1'b1;
    end
    if (bypass) begin
      if (stage_count_next == 2'd0) begin
        stage0_next = s_data;
      end else begin
        stage1_next = s_data;
      end
      stage_count_next = stage_count_next + 1'b1;
    end
  end

  always @(posedge clk) begin
    stage0_reg <= stage0_next;
    stage1_reg <= stage1_next;
  end

  // Control state
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_count_reg <= {STAGE_W{1'b0}};
      fetch_reg       <= 1'b0;
      wr_addr_reg     <= {ADDR_W{1'b0}};
      rd_addr_reg     <= {ADDR_W{1'b0}};
      ram_count_reg   <= {COUNT_W{1'b0}};
      count_reg       <= {COUNT_W{1'b0}};
    end else begin
      stage_count_reg <= stage_count_next;
      fetch_reg       <= ram_rd_en;
      if (ram_wr_en) begin
        wr_addr_reg <= (wr_addr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : wr_addr_reg + 1'b1;
      end
      if (ram_rd_en) begin
        rd_addr_reg <= (rd_addr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : rd_addr_reg + 1'b1;
      end
      if (ram_wr_en && !ram_rd_en) begin
        ram_count_reg <= ram_count_reg + 1'b1;
      end else if (ram_rd_en && !ram_wr_en) begin
        ram_count_reg <= ram_count_reg - 1'b1;
      end
      if (push && !pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (pop && !push) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  // Storage
  thb_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(wr_addr_reg),
      .wr_data(s_data),
      .rd_en  (ram_rd_en),
      .rd_addr(rd_addr_reg),
      .rd_data(ram_rd_data)
  );

endmodule
