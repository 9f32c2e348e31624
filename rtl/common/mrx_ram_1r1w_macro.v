// ============================================================================
// mrx_ram_1r1w_macro.v : 1R1W RAM tiled from ASAP7 register-file macros
// ============================================================================

module mrx_ram_1r1w_macro #(
    parameter integer DATA_W = 32,
    parameter integer DEPTH  = 1024,
    parameter integer ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              wr_enable,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [DATA_W-1:0] wr_data,
    input  wire              rd_enable,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [DATA_W-1:0] rd_data
);

  localparam integer TILE_DEPTH = 128;
  localparam integer TILE_ADDR_W = 7;
  localparam integer TILE_W = 64;
  localparam integer COLS = (DATA_W + TILE_W - 1) / TILE_W;
  localparam integer ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer WIDE_W = COLS * TILE_W;

  wire [     WIDE_W-1:0] wide_wdata = {{(WIDE_W - DATA_W) {1'b0}}, wr_data};
  wire [      ROW_W-1:0] write_row;
  wire [      ROW_W-1:0] read_row;
  reg  [      ROW_W-1:0] read_row_reg;
  wire [ROWS*WIDE_W-1:0] row_rdata;

  generate
    if (ROWS > 1) begin : g_row_sel
      assign write_row = wr_addr[ADDR_W-1:TILE_ADDR_W];
      assign read_row  = rd_addr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign write_row = 1'b0;
      assign read_row  = 1'b0;
    end
  endgenerate

  always @(posedge clk) begin
    if (rd_enable) read_row_reg <= read_row;
  end

  genvar row, col;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_rows
      for (col = 0; col < COLS; col = col + 1) begin : g_cols
        fakeregfile_128x64 u_tile (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (rd_enable & (read_row == row)),
            .raddr_in (rd_addr[TILE_ADDR_W-1:0]),
            .rdata_out(row_rdata[row*WIDE_W+col*TILE_W+:TILE_W]),
            .wen_in   (wr_enable & (write_row == row)),
            .waddr_in (wr_addr[TILE_ADDR_W-1:0]),
            .wdata_in (wide_wdata[col*TILE_W+:TILE_W]),
            .wmask_in ({TILE_W{1'b1}})
        );
      end
    end
  endgenerate

  assign rd_data = row_rdata[read_row_reg*WIDE_W+:DATA_W];

endmodule
