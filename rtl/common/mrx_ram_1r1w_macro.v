// ============================================================================
// mrx_ram_1r1w_macro.v : 1R1W RAM tiled from ASAP7 register-file macros
// ============================================================================

module mrx_ram_1r1w_macro #(
    parameter integer DATA_W    = 32,
    parameter integer DEPTH     = 1024,
    parameter integer ADDR_W    = $clog2(DEPTH),
    parameter integer INPUT_REG = 0
) (
    input  wire              clk,
    input  wire              wr_enable,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [DATA_W-1:0] wr_data,
    input  wire              rd_enable,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [DATA_W-1:0] rd_data
);

  localparam integer TILE_ADDR_W = 7;
  localparam integer TILE_W      = 64;
  localparam integer TILE_DEPTH  = 1 << TILE_ADDR_W;
  localparam integer FANOUT_MAX  = 8;
  localparam integer COLS        = (DATA_W + TILE_W - 1) / TILE_W;
  localparam integer ROWS        = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam integer ROW_W       = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer WIDE_W      = COLS * TILE_W;
  localparam integer GROUPS      = (ROWS + FANOUT_MAX - 1) / FANOUT_MAX;

  wire [     WIDE_W-1:0] wide_wdata;
  wire [TILE_ADDR_W-1:0] tile_wr_addr_in;
  wire [TILE_ADDR_W-1:0] tile_rd_addr_in;
  wire [      ROW_W-1:0] write_row;
  wire [      ROW_W-1:0] read_row;
  wire [      ROW_W-1:0] issue_row;
  wire                   read_issue;
  reg  [      ROW_W-1:0] read_row_reg;
  wire [ROWS*WIDE_W-1:0] row_rdata;

  // Zero extension to whole tiles
  generate
    if (WIDE_W > DATA_W) begin : g_wdata_pad
      assign wide_wdata = {{(WIDE_W - DATA_W) {1'b0}}, wr_data};
    end else begin : g_wdata_full
      assign wide_wdata = wr_data;
    end

    if (TILE_ADDR_W > ADDR_W) begin : g_addr_pad
      assign tile_wr_addr_in = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
      assign tile_rd_addr_in = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
    end else begin : g_addr_low
      assign tile_wr_addr_in = wr_addr[TILE_ADDR_W-1:0];
      assign tile_rd_addr_in = rd_addr[TILE_ADDR_W-1:0];
    end

    if (ROWS > 1) begin : g_row_sel
      assign write_row = wr_addr[ADDR_W-1:TILE_ADDR_W];
      assign read_row  = rd_addr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign write_row = 1'b0;
      assign read_row  = 1'b0;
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
        read_in_reg <= rd_enable;
        if (rd_enable) row_in_reg <= read_row;
      end

      assign issue_row  = row_in_reg;
      assign read_issue = read_in_reg;
    end else begin : g_row_direct
      assign issue_row  = read_row;
      assign read_issue = rd_enable;
    end
  endgenerate

  always @(posedge clk) begin
    if (read_issue) read_row_reg <= issue_row;
  end

  // --------------------------------------------------------------------------
  // Tiles
  // --------------------------------------------------------------------------
  // With INPUT_REG set, every column and group of up to eight rows gets its
  // own copy of the address and data registers, and every tile its own
  // enable registers, so no register drives more than eight macros.
  genvar row, col, group;
  generate
    for (col = 0; col < COLS; col = col + 1) begin : g_cols
      for (group = 0; group < GROUPS; group = group + 1) begin : g_groups
        wire [TILE_ADDR_W-1:0] tile_wr_addr;
        wire [     TILE_W-1:0] tile_wr_data;
        wire [TILE_ADDR_W-1:0] tile_rd_addr;

        if (INPUT_REG != 0) begin : g_input_reg
          reg [TILE_ADDR_W-1:0] wr_addr_reg;
          reg [     TILE_W-1:0] wr_data_reg;
          reg [TILE_ADDR_W-1:0] rd_addr_reg;

          always @(posedge clk) begin
            if (wr_enable) begin
              wr_addr_reg <= tile_wr_addr_in;
              wr_data_reg <= wide_wdata[col*TILE_W+:TILE_W];
            end
            if (rd_enable) rd_addr_reg <= tile_rd_addr_in;
          end

          assign tile_wr_addr = wr_addr_reg;
          assign tile_wr_data = wr_data_reg;
          assign tile_rd_addr = rd_addr_reg;
        end else begin : g_input_direct
          assign tile_wr_addr = tile_wr_addr_in;
          assign tile_wr_data = wide_wdata[col*TILE_W+:TILE_W];
          assign tile_rd_addr = tile_rd_addr_in;
        end

        for (row = group * FANOUT_MAX; row < (group + 1) * FANOUT_MAX && row < ROWS; row = row + 1) begin : g_rows
          localparam integer ROW_INDEX = row;

          wire tile_wr_enable;
          wire tile_rd_enable;

          if (INPUT_REG != 0) begin : g_enable_reg
            reg wr_enable_reg;
            reg rd_enable_reg;

            always @(posedge clk) begin
              wr_enable_reg <= wr_enable & (write_row == ROW_INDEX[ROW_W-1:0]);
              rd_enable_reg <= rd_enable & (read_row == ROW_INDEX[ROW_W-1:0]);
            end

            assign tile_wr_enable = wr_enable_reg;
            assign tile_rd_enable = rd_enable_reg;
          end else begin : g_enable_direct
            assign tile_wr_enable = wr_enable & (write_row == ROW_INDEX[ROW_W-1:0]);
            assign tile_rd_enable = rd_enable & (read_row == ROW_INDEX[ROW_W-1:0]);
          end

          fakeregfile_128x64 u_tile (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (tile_rd_enable),
              .raddr_in (tile_rd_addr),
              .rdata_out(row_rdata[row*WIDE_W+col*TILE_W+:TILE_W]),
              .wen_in   (tile_wr_enable),
              .waddr_in (tile_wr_addr),
              .wdata_in (tile_wr_data),
              .wmask_in ({TILE_W{1'b1}})
          );
        end
      end
    end
  endgenerate

  // Tile select
  assign rd_data = row_rdata[read_row_reg*WIDE_W+:DATA_W];

endmodule
