// =============================================================================
// thb_ram_sp.v
// Single-port RAM wrapper
// =============================================================================

module thb_ram_sp #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 64,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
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
  reg [WIDTH-1:0] rdata_reg;

  // ===========================================================================
  // Behavioural model
  // ===========================================================================

  generate
    if (!USE_MACRO) begin : g_model
      assign rdata = rdata_reg;

      // Write leaves rdata unchanged
      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem_reg[addr] <= wdata;
          end else begin
            rdata_reg <= mem_reg[addr];
          end
        end
      end

      // =========================================================================
      // Fakeram grid
      // =========================================================================

    end else begin : g_macro
      localparam MACRO_DEPTH = (DEPTH > 256) ? 2048 : (DEPTH > 128) ? 256 : 128;
      localparam MACRO_WIDTH = (DEPTH > 256) ? 39 : (DEPTH > 128) ? 32 : 64;
      localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam GRID_W = COLUMNS * MACRO_WIDTH;

      wire [MACRO_ADDR_W-1:0] macro_addr;
      wire [       ROW_W-1:0] row;
      wire [      GRID_W-1:0] grid_wdata;
      wire [      GRID_W-1:0] row_rdata  [0:ROWS-1];
      reg  [       ROW_W-1:0] row_reg;
      reg                     read_reg;
      reg  [       WIDTH-1:0] held_reg;

      // Address split
      if (ADDR_W > MACRO_ADDR_W) begin : g_rows
        assign macro_addr = addr[MACRO_ADDR_W-1:0];
        assign row = addr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_one_row
        assign macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
        assign row = {ROW_W{1'b0}};
      end

      assign grid_wdata = {{(GRID_W - WIDTH) {1'b0}}, wdata};

      genvar r, c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire row_en = en && (row == r);

        for (c = 0; c < COLUMNS; c = c + 1) begin : g_col
          wire [MACRO_WIDTH-1:0] column_wdata = grid_wdata[c*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] column_rdata;

          assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = column_rdata;

          if (MACRO_DEPTH == 2048) begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (column_wdata),
                .rd_out (column_rdata)
            );
          end else if (MACRO_DEPTH == 256) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (column_wdata),
                .rd_out (column_rdata)
            );
          end else begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (column_wdata),
                .rd_out (column_rdata)
            );
          end
        end
      end

      // Read row select
      always @(posedge clk) begin
        read_reg <= en && !we;
        if (en && !we) begin
          row_reg <= row;
        end
      end

      // The macro output is only trusted in the cycle after a read, and a copy
      // is held otherwise, so rdata keeps the behavioural model's hold rule.
      assign rdata = read_reg ? row_rdata[row_reg][WIDTH-1:0] : held_reg;

      always @(posedge clk) begin
        held_reg <= rdata;
      end
    end
  endgenerate

endmodule
