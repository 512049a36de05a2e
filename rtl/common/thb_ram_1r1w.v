// =============================================================================
// thb_ram_1r1w.v
// One-read one-write RAM wrapper
// =============================================================================

module thb_ram_1r1w #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 64,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

`ifdef THB_SYNTH_MACROS
  localparam USE_MACRO = (WIDTH * DEPTH > 4096);
`else
  localparam USE_MACRO = 0;
`endif

  // The array stays at module scope so testbenches reach it by the same path.
  // It shrinks to one word when macros hold the contents.
  localparam MODEL_DEPTH = USE_MACRO ? 1 : DEPTH;

  reg [WIDTH-1:0] mem_reg[0:MODEL_DEPTH-1];
  reg [WIDTH-1:0] rd_data_reg;

  // ===========================================================================
  // Behavioural model
  // ===========================================================================

  generate
    if (!USE_MACRO) begin : g_model
      assign rd_data = rd_data_reg;

      // Write port
      always @(posedge clk) begin
        if (wr_en) begin
          mem_reg[wr_addr] <= wr_data;
        end
      end

      // Read port, old data on a same-address write
      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= mem_reg[rd_addr];
        end
      end

      // =========================================================================
      // Fakeregfile grid
      // =========================================================================

    end else begin : g_macro
      localparam MACRO_DEPTH = (DEPTH > 64) ? 128 : (DEPTH > 32) ? 64 : 32;
      localparam MACRO_WIDTH = (DEPTH > 32) ? 64 : 46;
      localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam GRID_W = COLUMNS * MACRO_WIDTH;

      wire [MACRO_ADDR_W-1:0] macro_wr_addr;
      wire [MACRO_ADDR_W-1:0] macro_rd_addr;
      wire [       ROW_W-1:0] wr_row;
      wire [       ROW_W-1:0] rd_row;
      wire [      GRID_W-1:0] grid_wr_data;
      wire [      GRID_W-1:0] row_rd_data   [0:ROWS-1];
      reg  [       ROW_W-1:0] rd_row_reg;
      reg                     read_reg;
      reg  [       WIDTH-1:0] held_reg;

      // Address split
      if (ADDR_W > MACRO_ADDR_W) begin : g_rows
        assign macro_wr_addr = wr_addr[MACRO_ADDR_W-1:0];
        assign macro_rd_addr = rd_addr[MACRO_ADDR_W-1:0];
        assign wr_row = wr_addr[ADDR_W-1:MACRO_ADDR_W];
        assign rd_row = rd_addr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_one_row
        assign macro_wr_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
        assign macro_rd_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
        assign wr_row = {ROW_W{1'b0}};
        assign rd_row = {ROW_W{1'b0}};
      end

      assign grid_wr_data = {{(GRID_W - WIDTH) {1'b0}}, wr_data};

      genvar r, c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire row_wr_en = wr_en && (wr_row == r);
        wire row_rd_en = rd_en && (rd_row == r);

        for (c = 0; c < COLUMNS; c = c + 1) begin : g_col
          wire [MACRO_WIDTH-1:0] column_wr_data = grid_wr_data[c*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] column_rd_data;

          assign row_rd_data[r][c*MACRO_WIDTH+:MACRO_WIDTH] = column_rd_data;

          if (MACRO_DEPTH == 128) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk),
                .wen_in   (row_wr_en),
                .waddr_in (macro_wr_addr),
                .wdata_in (column_wr_data),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rclk     (clk),
                .ren_in   (row_rd_en),
                .raddr_in (macro_rd_addr),
                .rdata_out(column_rd_data)
            );
          end else if (MACRO_DEPTH == 64) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk),
                .wen_in   (row_wr_en),
                .waddr_in (macro_wr_addr),
                .wdata_in (column_wr_data),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rclk     (clk),
                .ren_in   (row_rd_en),
                .raddr_in (macro_rd_addr),
                .rdata_out(column_rd_data)
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk),
                .wen_in   (row_wr_en),
                .waddr_in (macro_wr_addr),
                .wdata_in (column_wr_data),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rclk     (clk),
                .ren_in   (row_rd_en),
                .raddr_in (macro_rd_addr),
                .rdata_out(column_rd_data)
            );
          end
        end
      end

      // Read row select
      always @(posedge clk) begin
        read_reg <= rd_en;
        if (rd_en) begin
          rd_row_reg <= rd_row;
        end
      end

      // The macro output is only trusted in the cycle after a read, and a copy
      // is held otherwise, so rd_data keeps the behavioural model's hold rule.
      assign rd_data = read_reg ? row_rd_data[rd_row_reg][WIDTH-1:0] : held_reg;

      always @(posedge clk) begin
        held_reg <= rd_data;
      end
    end
  endgenerate

endmodule
