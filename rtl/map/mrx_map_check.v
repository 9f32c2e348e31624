// ============================================================================
// mrx_map_check.v : pattern capacity check at frame start
// ============================================================================

module mrx_map_check #(
    parameter integer NUM_LAYER = 2
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [511:0] pattern_both,
    input  wire         chk_bank,
    input  wire [  5:0] chk_cluster_size,
    output reg          chk_ok
);

  localparam integer ROWS = 4;
  localparam integer POSITIONS = 32;
  localparam [1:0] TYPE_PILOT0 = 2'd2;
  localparam [1:0] TYPE_PILOT1 = 2'd3;

  wire [255:0] pattern = chk_bank ? pattern_both[511:256] : pattern_both[255:0];

  // --------------------------------------------------------------------------
  // Pilot masks
  // --------------------------------------------------------------------------
  reg [POSITIONS-1:0] row_pilots[0:ROWS-1];
  reg [POSITIONS-1:0] layer0_union;
  reg [POSITIONS-1:0] layer1_union;
  integer row;
  integer position;

  always @(*) begin
    layer0_union = {POSITIONS{1'b0}};
    layer1_union = {POSITIONS{1'b0}};
    for (row = 0; row < ROWS; row = row + 1) begin
      for (position = 0; position < POSITIONS; position = position + 1) begin
        row_pilots[row][position] = (position < chk_cluster_size) &&
            (pattern[(row*POSITIONS+position)*2+1] == 1'b1);
        if ((position < chk_cluster_size) &&
            (pattern[(row*POSITIONS+position)*2+:2] == TYPE_PILOT0))
          layer0_union[position] = 1'b1;
        if ((position < chk_cluster_size) &&
            (pattern[(row*POSITIONS+position)*2+:2] == TYPE_PILOT1))
          layer1_union[position] = 1'b1;
      end
    end
  end

  // Byte-wide partial counts
  function [3:0] count_byte;
    input [7:0] value;
    integer bit_index;
    begin
      count_byte = 4'd0;
      for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1)
      count_byte = count_byte + {3'd0, value[bit_index]};
    end
  endfunction

  function [15:0] count_bytes;
    input [31:0] value;
    begin
      count_bytes = {
        count_byte(value[31:24]),
        count_byte(value[23:16]),
        count_byte(value[15:8]),
        count_byte(value[7:0])
      };
    end
  endfunction

  function [5:0] sum_counts;
    input [15:0] counts;
    begin
      sum_counts = {2'd0, counts[3:0]} + {2'd0, counts[7:4]} + {2'd0, counts[11:8]} + {2'd0, counts[15:12]};
    end
  endfunction

  // --------------------------------------------------------------------------
  // Stage 1
  // --------------------------------------------------------------------------
  reg  [15:0] row_counts_reg                  [0:ROWS-1];
  reg  [15:0] layer0_counts_reg;
  reg  [15:0] layer1_counts_reg;
  reg         layer1_any_reg;
  reg  [ 2:0] row_limit_reg;
  reg  [ 3:0] stream_limit_reg;

  wire [ 3:0] quarter = chk_cluster_size[5:2];
  wire [ 4:0] half = chk_cluster_size[5:1];

  always @(posedge clk) begin
    if (!rst_n) begin
      layer1_any_reg <= 1'b0;
    end else begin
      layer1_any_reg <= |layer1_union;
    end
  end

  integer stage_row;
  always @(posedge clk) begin
    for (stage_row = 0; stage_row < ROWS; stage_row = stage_row + 1)
    row_counts_reg[stage_row] <= count_bytes(row_pilots[stage_row]);
    layer0_counts_reg <= count_bytes(layer0_union);
    layer1_counts_reg <= count_bytes(layer1_union);
    row_limit_reg     <= (quarter > 4'd4) ? 3'd4 : quarter[2:0];
    stream_limit_reg  <= (half > 5'd8) ? 4'd8 : half[3:0];
  end

  // --------------------------------------------------------------------------
  // Stage 2
  // --------------------------------------------------------------------------
  reg rows_ok;
  integer check_row;
  always @(*) begin
    rows_ok = 1'b1;
    for (check_row = 0; check_row < ROWS; check_row = check_row + 1)
    if (sum_counts(row_counts_reg[check_row]) > {3'd0, row_limit_reg}) rows_ok = 1'b0;
  end

  wire [6:0] streams = {1'b0, sum_counts(
      layer0_counts_reg
  )} + {1'b0, sum_counts(
      layer1_counts_reg
  )};
  wire streams_ok = (streams <= {3'd0, stream_limit_reg});
  wire layers_ok = (NUM_LAYER > 1) || !layer1_any_reg;

  always @(posedge clk) begin
    if (!rst_n) chk_ok <= 1'b0;
    else chk_ok <= rows_ok & streams_ok & layers_ok;
  end

endmodule
