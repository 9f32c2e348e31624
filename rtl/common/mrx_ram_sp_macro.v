// ============================================================================
// mrx_ram_sp_macro.v : single-port RAM tiled from ASAP7 fakeram macros
// ============================================================================

module mrx_ram_sp_macro #(
    parameter integer DATA_W = 32,
    parameter integer DEPTH  = 4096,
    parameter integer ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              enable,
    input  wire              write,
    input  wire [ADDR_W-1:0] addr,
    input  wire [DATA_W-1:0] wdata,
    output wire [DATA_W-1:0] rdata
);

  // Deep arrays use 2048x39 tiles, shallow ones 256x32 tiles
  localparam integer DEEP = (DEPTH >= 2048) ? 1 : 0;
  localparam integer TILE_DEPTH = (DEEP != 0) ? 2048 : 256;
  localparam integer TILE_ADDR_W = (DEEP != 0) ? 11 : 8;
  localparam integer TILE_W = (DEEP != 0) ? 39 : 32;
  localparam integer COLS = (DATA_W + TILE_W - 1) / TILE_W;
  localparam integer ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer WIDE_W = COLS * TILE_W;

  wire [  WIDE_W-1:0] wide_wdata = {{(WIDE_W - DATA_W) {1'b0}}, wdata};
  wire [   ROW_W-1:0] row_sel;
  reg  [   ROW_W-1:0] row_sel_reg;
  wire [ROWS*WIDE_W-1:0] row_rdata;

  generate
    if (ROWS > 1) begin : g_row_sel
      assign row_sel = addr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign row_sel = 1'b0;
    end
  endgenerate

  always @(posedge clk) begin
    if (enable & ~write) row_sel_reg <= row_sel;
  end

  genvar row, col;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_rows
      wire row_enable = enable & (row_sel == row);
      for (col = 0; col < COLS; col = col + 1) begin : g_cols
        if (DEEP != 0) begin : g_deep
          fakeram7_2048x39 u_tile (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write),
              .addr_in(addr[TILE_ADDR_W-1:0]),
              .wd_in  (wide_wdata[col*TILE_W+:TILE_W]),
              .rd_out (row_rdata[row*WIDE_W+col*TILE_W+:TILE_W])
          );
        end else begin : g_shallow
          fakeram7_256x32 u_tile (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write),
              .addr_in(addr[TILE_ADDR_W-1:0]),
              .wd_in  (wide_wdata[col*TILE_W+:TILE_W]),
              .rd_out (row_rdata[row*WIDE_W+col*TILE_W+:TILE_W])
          );
        end
      end
    end
  endgenerate

  assign rdata = row_rdata[row_sel_reg*WIDE_W+:DATA_W];

endmodule
