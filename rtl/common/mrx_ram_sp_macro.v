// ============================================================================
// mrx_ram_sp_macro.v : single-port RAM tiled from ASAP7 fakeram macros
// ============================================================================

module mrx_ram_sp_macro #(
    parameter integer DATA_W    = 32,
    parameter integer DEPTH     = 4096,
    parameter integer ADDR_W    = $clog2(DEPTH),
    parameter integer INPUT_REG = 0
) (
    input  wire              clk,
    input  wire              enable,
    input  wire              write,
    input  wire [ADDR_W-1:0] addr,
    input  wire [DATA_W-1:0] wdata,
    output wire [DATA_W-1:0] rdata
);

  // --------------------------------------------------------------------------
  // Tile choice
  // --------------------------------------------------------------------------
  localparam integer KIND_DEEP    = 0;  // fakeram7_2048x39
  localparam integer KIND_WIDE    = 1;  // fakeram7_256x256
  localparam integer KIND_WIDE_64 = 2;  // fakeram7_64x256
  localparam integer KIND_SMALL   = 3;  // fakeram7_256x32

  localparam integer WIDE_MIN_W = 128;
  localparam integer FANOUT_MAX = 8;

  localparam integer KIND = (DEPTH >= 2048) ? KIND_DEEP :
                            (DATA_W < WIDE_MIN_W) ? KIND_SMALL :
                            (DEPTH <= 64) ? KIND_WIDE_64 : KIND_WIDE;

  localparam integer TILE_ADDR_W = (KIND == KIND_DEEP) ? 11 : (KIND == KIND_WIDE_64) ? 6 : 8;
  localparam integer TILE_W      = (KIND == KIND_DEEP) ? 39 : (KIND == KIND_SMALL) ? 32 : 256;
  localparam integer TILE_DEPTH  = 1 << TILE_ADDR_W;
  localparam integer COLS        = (DATA_W + TILE_W - 1) / TILE_W;
  localparam integer ROWS        = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam integer ROW_W       = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer WIDE_W      = COLS * TILE_W;
  localparam integer GROUPS      = (ROWS + FANOUT_MAX - 1) / FANOUT_MAX;

  wire [     WIDE_W-1:0] wide_wdata;
  wire [TILE_ADDR_W-1:0] tile_addr_in;
  wire [      ROW_W-1:0] row_sel;
  wire [      ROW_W-1:0] read_row;
  wire                   read_issue;
  reg  [      ROW_W-1:0] read_row_reg;
  wire [ROWS*WIDE_W-1:0] row_rdata;

  // Zero extension to whole tiles
  generate
    if (WIDE_W > DATA_W) begin : g_wdata_pad
      assign wide_wdata = {{(WIDE_W - DATA_W) {1'b0}}, wdata};
    end else begin : g_wdata_full
      assign wide_wdata = wdata;
    end

    if (TILE_ADDR_W > ADDR_W) begin : g_addr_pad
      assign tile_addr_in = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, addr};
    end else begin : g_addr_low
      assign tile_addr_in = addr[TILE_ADDR_W-1:0];
    end

    if (ROWS > 1) begin : g_row_sel
      assign row_sel = addr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign row_sel = 1'b0;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Read row for the tile select
  // --------------------------------------------------------------------------
  generate
    if (INPUT_REG != 0) begin : g_row_reg
      reg [ROW_W-1:0] row_in_reg;
      reg             read_in_reg;

      always @(posedge clk) begin
        read_in_reg <= enable & ~write;
        if (enable) row_in_reg <= row_sel;
      end

      assign read_row   = row_in_reg;
      assign read_issue = read_in_reg;
    end else begin : g_row_direct
      assign read_row   = row_sel;
      assign read_issue = enable & ~write;
    end
  endgenerate

  always @(posedge clk) begin
    if (read_issue) read_row_reg <= read_row;
  end

  // --------------------------------------------------------------------------
  // Tiles
  // --------------------------------------------------------------------------
  // With INPUT_REG set, every column and group of up to eight rows gets its
  // own copy of the address, write and data registers, and every tile its
  // own enable register, so no register drives more than eight macros.
  genvar row, col, group;
  generate
    for (col = 0; col < COLS; col = col + 1) begin : g_cols
      for (group = 0; group < GROUPS; group = group + 1) begin : g_groups
        wire [TILE_ADDR_W-1:0] tile_addr;
        wire                   tile_write;
        wire [     TILE_W-1:0] tile_wdata;

        if (INPUT_REG != 0) begin : g_input_reg
          reg [TILE_ADDR_W-1:0] addr_reg;
          reg                   write_reg;
          reg [     TILE_W-1:0] wdata_reg;

          always @(posedge clk) begin
            if (enable) begin
              addr_reg  <= tile_addr_in;
              write_reg <= write;
              wdata_reg <= wide_wdata[col*TILE_W+:TILE_W];
            end
          end

          assign tile_addr  = addr_reg;
          assign tile_write = write_reg;
          assign tile_wdata = wdata_reg;
        end else begin : g_input_direct
          assign tile_addr  = tile_addr_in;
          assign tile_write = write;
          assign tile_wdata = wide_wdata[col*TILE_W+:TILE_W];
        end

        for (row = group * FANOUT_MAX; row < (group + 1) * FANOUT_MAX && row < ROWS; row = row + 1) begin : g_rows
          localparam integer ROW_INDEX = row;

          wire              tile_enable;
          wire [TILE_W-1:0] tile_rdata;

          if (INPUT_REG != 0) begin : g_enable_reg
            reg enable_reg;

            always @(posedge clk) begin
              enable_reg <= enable & (row_sel == ROW_INDEX[ROW_W-1:0]);
            end

            assign tile_enable = enable_reg;
          end else begin : g_enable_direct
            assign tile_enable = enable & (row_sel == ROW_INDEX[ROW_W-1:0]);
          end

          if (KIND == KIND_DEEP) begin : g_deep
            fakeram7_2048x39 u_tile (
                .clk    (clk),
                .ce_in  (tile_enable),
                .we_in  (tile_write),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (KIND == KIND_WIDE) begin : g_wide
            fakeram7_256x256 u_tile (
                .clk    (clk),
                .ce_in  (tile_enable),
                .we_in  (tile_write),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (KIND == KIND_WIDE_64) begin : g_wide_64
            fakeram7_64x256 u_tile (
                .clk    (clk),
                .ce_in  (tile_enable),
                .we_in  (tile_write),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else begin : g_small
            fakeram7_256x32 u_tile (
                .clk    (clk),
                .ce_in  (tile_enable),
                .we_in  (tile_write),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end

          assign row_rdata[row*WIDE_W+col*TILE_W+:TILE_W] = tile_rdata;
        end
      end
    end
  endgenerate

  // Tile select
  assign rdata = row_rdata[read_row_reg*WIDE_W+:DATA_W];

endmodule
