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
  // Stage 1: pilot masks below S
  // --------------------------------------------------------------------------
  // Only the masks are registered here. Each flop takes a few table bits and
  // can sit near them, while the counts, which gather every position, start
  // in stage 2 from flops that can be placed together.
  reg [ROWS*POSITIONS-1:0] row_pilots;
  reg [POSITIONS-1:0] layer0_union;
  reg [POSITIONS-1:0] layer1_union;
  integer row;
  integer position;

  always @(*) begin
    layer0_union = {POSITIONS{1'b0}};
    layer1_union = {POSITIONS{1'b0}};
    for (row = 0; row < ROWS; row = row + 1) begin
      for (position = 0; position < POSITIONS; position = position + 1) begin
        row_pilots[row*POSITIONS+position] = (position < chk_cluster_size) &&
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

  reg  [ROWS*POSITIONS-1:0] row_pilots_reg;
  reg  [     POSITIONS-1:0] layer0_union_reg;
  reg  [     POSITIONS-1:0] layer1_union_reg;
  reg  [               2:0] row_limit_reg;
  reg  [               3:0] stream_limit_reg;

  wire [               3:0] quarter = chk_cluster_size[5:2];
  wire [               4:0] half = chk_cluster_size[5:1];

  always @(posedge clk) begin
    row_pilots_reg   <= row_pilots;
    layer0_union_reg <= layer0_union;
    layer1_union_reg <= layer1_union;
    row_limit_reg    <= (quarter > 4'd4) ? 3'd4 : quarter[2:0];
    stream_limit_reg <= (half > 5'd8) ? 4'd8 : half[3:0];
  end

  // --------------------------------------------------------------------------
  // Stage 2: counts and limits
  // --------------------------------------------------------------------------
  function [3:0] count_byte;
    input [7:0] value;
    integer bit_index;
    begin
      count_byte = 4'd0;
      for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1)
      count_byte = count_byte + {3'd0, value[bit_index]};
    end
  endfunction

  function [5:0] count_word;
    input [31:0] value;
    begin
      count_word = {2'd0, count_byte(value[7:0])} + {2'd0, count_byte(value[15:8])} +
          {2'd0, count_byte(value[23:16])} + {2'd0, count_byte(value[31:24])};
    end
  endfunction

  reg rows_ok;
  integer check_row;

  always @(*) begin
    rows_ok = 1'b1;
    for (check_row = 0; check_row < ROWS; check_row = check_row + 1)
    if (count_word(row_pilots_reg[check_row*POSITIONS+:POSITIONS]) > {3'd0, row_limit_reg})
      rows_ok = 1'b0;
  end

  wire [6:0] streams = {1'b0, count_word(layer0_union_reg)} + {1'b0, count_word(layer1_union_reg)};
  wire streams_ok = (streams <= {3'd0, stream_limit_reg});
  wire layers_ok = (NUM_LAYER > 1) || !(|layer1_union_reg);

  always @(posedge clk) begin
    if (!rst_n) chk_ok <= 1'b0;
    else chk_ok <= rows_ok & streams_ok & layers_ok;
  end

endmodule
